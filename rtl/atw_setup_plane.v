// Plane-record prefetch: burst requests per started band and the in-order record buffer.
`include "atw_defines.vh"

module atw_setup_plane #(
    parameter AXI_ADDR_WIDTH = 40
) (
    input clk,
    input rst_n,

    // Configuration
    input [                11:0] cfg_out_width,
    input [2*AXI_ADDR_WIDTH-1:0] cfg_plane_base,
    input                        drain_request,

    // Band starts, one per band's first tile command
    input                   band_start_valid,
    input [`ATW_BAND_W-1:0] band_start_band,

    // Burst requests
    output                      m_plane_valid,
    input                       m_plane_ready,
    output [AXI_ADDR_WIDTH-1:0] m_plane_addr,
    output [   `ATW_BAND_W-1:0] m_plane_band,

    // Records from memory
    input          s_record_valid,
    output         s_record_ready,
    // verilator lint_off UNUSEDSIGNAL
    // The reserved bytes of a record are not kept.
    input  [127:0] s_record_data,
    // verilator lint_on UNUSEDSIGNAL
    input          s_record_error,

    // Records in tile order, padding removed
    output        m_entry_valid,
    input         m_entry_ready,
    output [47:0] m_entry_normal,
    output [31:0] m_entry_rho,
    output        m_entry_error
);

  localparam ADDR_W = AXI_ADDR_WIDTH;
  localparam RECORDS = 8;
  localparam RECORDS_PER_BURST = 4;
  localparam CREDIT_W = 4;
  localparam TILES_W = 7;
  localparam BURST_W = 6;
  localparam INDEX_W = 12;  // burst index within an eye's array
  localparam RECORD_INDEX_W = BURST_W + 2;
  localparam ENTRY_W = 48 + 32 + 1;
  localparam BAND_FIFO_DEPTH = 4;
  localparam [CREDIT_W-1:0] FULL_CREDIT = RECORDS;
  localparam [CREDIT_W-1:0] BURST_CREDIT = RECORDS_PER_BURST;

  // ROW GEOMETRY
  // Tiles per row are ceil(width / 32) and bursts per row ceil(width / 128).
  reg [TILES_W-1:0] tiles_per_row_reg;
  reg [BURST_W-1:0] bursts_per_row_reg;

  always @(posedge clk) begin
    tiles_per_row_reg  <= cfg_out_width[11:5] + {6'd0, cfg_out_width[4:0] != 5'd0};
    bursts_per_row_reg <= {1'b0, cfg_out_width[11:7]} + {5'd0, cfg_out_width[6:0] != 7'd0};
  end

  // BAND STARTS
  wire                   band_valid;
  wire                   band_ready;
  wire [`ATW_BAND_W-1:0] band_head;
  // verilator lint_off UNUSEDSIGNAL
  // Overflow of the two buffers is checked by their own bound checkers.
  wire                   band_push_ready;
  wire [            2:0] band_level;
  wire [            3:0] record_level;
  // verilator lint_on UNUSEDSIGNAL

  atw_fifo #(
      .WIDTH(`ATW_BAND_W),
      .DEPTH(BAND_FIFO_DEPTH)
  ) u_band_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(band_start_valid),
      .s_ready(band_push_ready),
      .s_data (band_start_band),
      .m_valid(band_valid),
      .m_ready(band_ready),
      .m_data (band_head),
      .level  (band_level)
  );

  // REQUEST GENERATOR
  reg active_reg;
  reg eye_reg;
  reg [BURST_W-1:0] burst_reg;
  reg [INDEX_W-1:0] row_first_reg;
  reg [INDEX_W-1:0] burst_index_reg;
  reg [`ATW_BAND_W-1:0] band_reg;
  reg [CREDIT_W-1:0] credit_reg;
  reg plane_valid_reg;
  reg [ADDR_W-1:0] plane_addr_reg;
  reg [`ATW_BAND_W-1:0] plane_band_reg;

  wire [INDEX_W-1:0] row_first = band_head * bursts_per_row_reg;
  wire [ADDR_W-1:0] eye_base = eye_reg ? cfg_plane_base[ADDR_W+:ADDR_W] : cfg_plane_base[0+:ADDR_W];
  wire [ADDR_W-1:0] burst_offset = {{(ADDR_W - INDEX_W - 6) {1'b0}}, burst_index_reg, 6'd0};
  wire slot_free = !plane_valid_reg || m_plane_ready;
  wire request = active_reg && slot_free && (credit_reg >= BURST_CREDIT) && !drain_request;
  wire last_burst = (burst_reg + 1'b1 == bursts_per_row_reg);

  assign band_ready = !active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg      <= 1'b0;
      eye_reg         <= 1'b0;
      burst_reg       <= {BURST_W{1'b0}};
      row_first_reg   <= {INDEX_W{1'b0}};
      burst_index_reg <= {INDEX_W{1'b0}};
      band_reg        <= {`ATW_BAND_W{1'b0}};
    end else if (!active_reg) begin
      if (band_valid) begin
        active_reg      <= 1'b1;
        eye_reg         <= 1'b0;
        burst_reg       <= {BURST_W{1'b0}};
        row_first_reg   <= row_first;
        burst_index_reg <= row_first;
        band_reg        <= band_head;
      end
    end else if (request) begin
      if (!last_burst) begin
        burst_reg       <= burst_reg + 1'b1;
        burst_index_reg <= burst_index_reg + 1'b1;
      end else if (!eye_reg) begin
        eye_reg         <= 1'b1;
        burst_reg       <= {BURST_W{1'b0}};
        burst_index_reg <= row_first_reg;
      end else begin
        active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      plane_valid_reg <= 1'b0;
    end else if (slot_free) begin
      plane_valid_reg <= request;
    end
  end

  always @(posedge clk) begin
    if (request) begin
      plane_addr_reg <= eye_base + burst_offset;
      plane_band_reg <= band_reg;
    end
  end

  // RECORD BUFFER
  // Records past the last tile of a row fill the burst only, so they are
  // taken and dropped here and their slot goes straight back to the credit.
  reg  [RECORD_INDEX_W-1:0] record_index_reg;
  wire                      record_take;
  wire                      record_padding = (record_index_reg >= {1'b0, tiles_per_row_reg});
  wire                      record_last = (record_index_reg + 1'b1 == {bursts_per_row_reg, 2'b00});
  wire                      buffer_ready;
  wire                      entry_take = m_entry_valid && m_entry_ready;
  wire [       ENTRY_W-1:0] entry_data;

  assign record_take = s_record_valid && buffer_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      record_index_reg <= {RECORD_INDEX_W{1'b0}};
    end else if (record_take) begin
      record_index_reg <= record_last ? {RECORD_INDEX_W{1'b0}} : record_index_reg + 1'b1;
    end
  end

  atw_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(RECORDS)
  ) u_record_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_record_valid && !record_padding),
      .s_ready(buffer_ready),
      .s_data ({s_record_error, s_record_data[95:64], s_record_data[47:0]}),
      .m_valid(m_entry_valid),
      .m_ready(m_entry_ready),
      .m_data (entry_data),
      .level  (record_level)
  );

  // CREDIT
  // A burst reserves four buffer slots when it is requested; a slot returns
  // when its record leaves the buffer or is dropped as padding.
  wire [CREDIT_W-1:0] credit_returned = {{(CREDIT_W - 1) {1'b0}}, entry_take} +
      {{(CREDIT_W - 1) {1'b0}}, record_take && record_padding};

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= FULL_CREDIT;
    end else begin
      credit_reg <= credit_reg + credit_returned - (request ? BURST_CREDIT : {CREDIT_W{1'b0}});
    end
  end

  // OUTPUTS
  assign m_plane_valid  = plane_valid_reg;
  assign m_plane_addr   = plane_addr_reg;
  assign m_plane_band   = plane_band_reg;
  assign s_record_ready = buffer_ready;
  assign m_entry_normal = entry_data[47:0];
  assign m_entry_rho    = entry_data[79:48];
  assign m_entry_error  = entry_data[80];

endmodule
