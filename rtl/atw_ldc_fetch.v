// AXI4 read master for mesh bursts and cache line fills.
`include "atw_ldc_defines.vh"

module atw_ldc_fetch #(
    parameter AXI_DATA_WIDTH  = 128,
    parameter AXI_ADDR_WIDTH  = 40,
    parameter MAX_READ_BURSTS = 32
) (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire [  AXI_ADDR_WIDTH-1:0] cfg_src_base,
    input wire [`ATW_LDC_PITCH_W-1:0] cfg_src_pitch,
    input wire [  AXI_ADDR_WIDTH-1:0] cfg_mesh_base,
    input wire [`ATW_LDC_PITCH_W-1:0] cfg_mesh_pitch,
    input wire                        flush,

    // Mesh reads
    input  wire                             mesh_req_valid,
    output wire                             mesh_req_ready,
    input  wire [  `ATW_LDC_MESH_ROW_W-1:0] mesh_req_row,
    input  wire [`ATW_LDC_MESH_BURST_W-1:0] mesh_req_burst,
    output wire                             mesh_data_valid,
    output wire [       AXI_DATA_WIDTH-1:0] mesh_data,
    output wire                             mesh_data_error,
    output wire                             mesh_data_last,

    // Line fills
    input  wire                               fill_req_valid,
    output wire                               fill_req_ready,
    input  wire [$clog2(MAX_READ_BURSTS)-1:0] fill_req_id,
    input  wire [    `ATW_LDC_LINE_ROW_W-1:0] fill_req_row,
    input  wire [ `ATW_LDC_LINE_COLUMN_W-1:0] fill_req_column,
    output wire                               fill_beat_valid,
    output wire [$clog2(MAX_READ_BURSTS)-1:0] fill_beat_id,
    output wire [        `ATW_LDC_BEAT_W-1:0] fill_beat_index,
    output wire [         AXI_DATA_WIDTH-1:0] fill_beat_data,
    output wire                               fill_done_valid,
    output wire [$clog2(MAX_READ_BURSTS)-1:0] fill_done_id,
    output wire                               fill_done_error,

    // AXI4 read channels
    output wire [$clog2(MAX_READ_BURSTS):0] m_axi_arid,
    output wire [       AXI_ADDR_WIDTH-1:0] m_axi_araddr,
    output wire [                      7:0] m_axi_arlen,
    output wire [                      2:0] m_axi_arsize,
    output wire [                      1:0] m_axi_arburst,
    output wire [                      3:0] m_axi_arcache,
    output wire [                      2:0] m_axi_arprot,
    output wire                             m_axi_arvalid,
    input  wire                             m_axi_arready,
    input  wire [$clog2(MAX_READ_BURSTS):0] m_axi_rid,
    input  wire [       AXI_DATA_WIDTH-1:0] m_axi_rdata,
    input  wire [                      1:0] m_axi_rresp,
    input  wire                             m_axi_rlast,
    input  wire                             m_axi_rvalid,
    output wire                             m_axi_rready,

    // Events and status
    output wire                      ev_read_error,
    output wire                      ev_read_error_mesh,
    output wire [AXI_ADDR_WIDTH-1:0] ev_read_error_address,
    output wire                      ev_fill_issued,
    output wire                      ev_mesh_issued,
    output wire                      fetch_idle
);

  // WIDTHS AND CONSTANTS
  localparam ADDR_W = AXI_ADDR_WIDTH;
  localparam DATA_W = AXI_DATA_WIDTH;
  localparam FILL_ID_W = $clog2(MAX_READ_BURSTS);
  localparam ID_W = FILL_ID_W + 1;
  localparam ID_COUNT = MAX_READ_BURSTS + 1;
  localparam COUNT_W = $clog2(MAX_READ_BURSTS + 1);
  localparam QUEUE_LEVEL_W = $clog2(MAX_READ_BURSTS + 1);
  localparam BEAT_INDEX_W = `ATW_LDC_BEAT_W;
  localparam ROW_W = `ATW_LDC_LINE_ROW_W;
  localparam COLUMN_W = `ATW_LDC_LINE_COLUMN_W;
  localparam MESH_ROW_W = `ATW_LDC_MESH_ROW_W;
  localparam MESH_BURST_W = `ATW_LDC_MESH_BURST_W;
  localparam PITCH_W = `ATW_LDC_PITCH_W;
  localparam PITCH_HALF_W = PITCH_W / 2;
  localparam PARTIAL_W = ROW_W + PITCH_HALF_W;
  localparam BURST_SHIFT = 6;  // 64-byte bursts
  localparam OFFSET_W = PARTIAL_W + PITCH_HALF_W;  // row times pitch plus the burst offset
  localparam LOW_W = 32;
  localparam HIGH_W = (ADDR_W > LOW_W) ? ADDR_W - LOW_W : 1;
  localparam BURST_BITS = 512;
  localparam BEATS = BURST_BITS / DATA_W;
  localparam REQUEST_W = FILL_ID_W + ROW_W + COLUMN_W;

  localparam [31:0] MESH_ID_VALUE = MAX_READ_BURSTS;
  localparam [31:0] LAST_BEAT_VALUE = BEATS - 1;
  localparam [31:0] SIZE_VALUE = $clog2(DATA_W / 8);
  localparam [31:0] LAST_SLOT_VALUE = MAX_READ_BURSTS - 1;
  localparam [ID_W-1:0] MESH_ID = MESH_ID_VALUE[ID_W-1:0];
  localparam [COUNT_W-1:0] MAX_OUTSTANDING = MESH_ID_VALUE[COUNT_W-1:0];
  localparam [7:0] BURST_LEN = LAST_BEAT_VALUE[7:0];
  localparam [2:0] BURST_SIZE = SIZE_VALUE[2:0];
  localparam [FILL_ID_W-1:0] LAST_SLOT = LAST_SLOT_VALUE[FILL_ID_W-1:0];
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [1:0] RESP_DECERR = 2'b11;

  // FILL REQUEST QUEUE
  wire                     queue_valid;
  wire                     queue_pop;
  wire [    REQUEST_W-1:0] queue_head;
  wire [QUEUE_LEVEL_W-1:0] queue_level;

  atw_fifo #(
      .WIDTH(REQUEST_W),
      .DEPTH(MAX_READ_BURSTS)
  ) u_fill_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fill_req_valid),
      .s_ready(fill_req_ready),
      .s_data ({fill_req_id, fill_req_row, fill_req_column}),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_head),
      .level  (queue_level)
  );

  wire [ COLUMN_W-1:0] queue_column = queue_head[0+:COLUMN_W];
  wire [    ROW_W-1:0] queue_row = queue_head[COLUMN_W+:ROW_W];
  wire [FILL_ID_W-1:0] queue_id = queue_head[COLUMN_W+ROW_W+:FILL_ID_W];

  // REQUEST SELECTION
  // Mesh requests win and are taken only with a free slot, so every one
  // reaches AR. The count of slots covers the address pipeline, the AR
  // register and the bursts in flight.
  reg                  ar_valid_reg;
  reg  [  COUNT_W-1:0] outstanding_reg;
  reg                  slot_free_reg;
  wire                 cancel_ready;
  wire                 advance = (!ar_valid_reg || m_axi_arready) && cancel_ready;
  wire                 take_mesh = mesh_req_valid && advance && slot_free_reg;
  wire                 take_fill = queue_valid && advance && slot_free_reg && !mesh_req_valid;
  wire                 take = take_mesh || take_fill;

  assign mesh_req_ready = advance && slot_free_reg;
  assign queue_pop      = take_fill;

  // ADDRESS PIPELINE
  // Every stage moves together on advance. The row product is split into two
  // 11x10 partial products, and the base add is split at bit 32 with the
  // carry taken into the AR stage.
  reg select_valid_reg;
  reg select_mesh_reg;
  reg [ID_W-1:0] select_id_reg;
  reg [ROW_W-1:0] select_row_reg;
  reg [COLUMN_W-1:0] select_column_reg;
  reg [ADDR_W-1:0] select_base_reg;
  reg [PITCH_W-1:0] select_pitch_reg;

  reg product_valid_reg;
  reg product_mesh_reg;
  reg [ID_W-1:0] product_id_reg;
  reg [PARTIAL_W-1:0] product_low_reg;
  reg [PARTIAL_W-1:0] product_high_reg;
  reg [COLUMN_W-1:0] product_column_reg;
  reg [ADDR_W-1:0] product_base_reg;

  reg offset_valid_reg;
  reg offset_mesh_reg;
  reg [ID_W-1:0] offset_id_reg;
  reg [OFFSET_W-1:0] offset_reg;
  reg [ADDR_W-1:0] offset_base_reg;

  reg low_valid_reg;
  reg low_mesh_reg;
  reg [ID_W-1:0] low_id_reg;

  wire [ADDR_W-1:0] select_base = mesh_req_valid ? cfg_mesh_base : cfg_src_base;
  wire [PITCH_W-1:0] select_pitch = mesh_req_valid ? cfg_mesh_pitch : cfg_src_pitch;
  wire [ROW_W-1:0] select_row = mesh_req_valid ?
      {{(ROW_W - MESH_ROW_W) {1'b0}}, mesh_req_row} : queue_row;
  wire [COLUMN_W-1:0] select_column = mesh_req_valid ?
      {{(COLUMN_W - MESH_BURST_W) {1'b0}}, mesh_req_burst} : queue_column;
  wire [ID_W-1:0] select_id = mesh_req_valid ? MESH_ID : {1'b0, queue_id};

  wire [OFFSET_W-1:0] offset_sum =
      {product_high_reg, {PITCH_HALF_W{1'b0}}}
      + {{(OFFSET_W - PARTIAL_W) {1'b0}}, product_low_reg}
      + {{(OFFSET_W - COLUMN_W - BURST_SHIFT) {1'b0}}, product_column_reg, {BURST_SHIFT{1'b0}}};

  always @(posedge clk) begin
    if (!rst_n) begin
      select_valid_reg  <= 1'b0;
      product_valid_reg <= 1'b0;
      offset_valid_reg  <= 1'b0;
      low_valid_reg     <= 1'b0;
    end else if (advance) begin
      select_valid_reg  <= take;
      product_valid_reg <= select_valid_reg;
      offset_valid_reg  <= product_valid_reg;
      low_valid_reg     <= offset_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      select_mesh_reg <= mesh_req_valid;
      select_id_reg <= select_id;
      select_row_reg <= select_row;
      select_column_reg <= select_column;
      select_base_reg <= select_base;
      select_pitch_reg <= select_pitch;

      product_mesh_reg <= select_mesh_reg;
      product_id_reg <= select_id_reg;
      product_low_reg <= {{PITCH_HALF_W{1'b0}}, select_row_reg}
          * {{ROW_W{1'b0}}, select_pitch_reg[0+:PITCH_HALF_W]};
      product_high_reg <= {{PITCH_HALF_W{1'b0}}, select_row_reg}
          * {{ROW_W{1'b0}}, select_pitch_reg[PITCH_HALF_W+:PITCH_HALF_W]};
      product_column_reg <= select_column_reg;
      product_base_reg <= select_base_reg;

      offset_mesh_reg <= product_mesh_reg;
      offset_id_reg <= product_id_reg;
      offset_reg <= offset_sum;
      offset_base_reg <= product_base_reg;

      low_mesh_reg <= offset_mesh_reg;
      low_id_reg <= offset_id_reg;
    end
  end

  // ISSUE OR CANCEL
  // A fill that reaches the AR stage under flush is cancelled instead of
  // issued. A mesh request always goes out.
  wire              issue = advance && low_valid_reg;
  wire              cancel = issue && !low_mesh_reg && flush;
  wire              load = issue && !cancel;
  wire [ADDR_W-1:0] ar_address;

  generate
    if (ADDR_W > LOW_W) begin : gen_high_address
      localparam [HIGH_W-1:0] HIGH_ONE = 1;
      localparam [HIGH_W-1:0] HIGH_ZERO = 0;

      reg [LOW_W:0] low_sum_reg;
      reg [HIGH_W-1:0] low_base_high_reg;

      always @(posedge clk) begin
        if (advance) begin
          low_sum_reg  <= {1'b0, offset_base_reg[LOW_W-1:0]}
              + {{(LOW_W + 1 - OFFSET_W) {1'b0}}, offset_reg};
          low_base_high_reg <= offset_base_reg[ADDR_W-1:LOW_W];
        end
      end

      assign ar_address = {
        low_base_high_reg + (low_sum_reg[LOW_W] ? HIGH_ONE : HIGH_ZERO), low_sum_reg[LOW_W-1:0]
      };
    end else begin : gen_low_address
      reg [LOW_W-1:0] low_sum_reg;

      always @(posedge clk) begin
        if (advance) begin
          low_sum_reg <= offset_base_reg[LOW_W-1:0] + {{(LOW_W - OFFSET_W) {1'b0}}, offset_reg};
        end
      end

      assign ar_address = low_sum_reg;
    end
  endgenerate

  // AR REGISTER
  reg  [  ID_W-1:0] ar_id_reg;
  reg  [ADDR_W-1:0] ar_addr_reg;

  wire              ar_fire = ar_valid_reg && m_axi_arready;
  wire              ar_mesh = (ar_id_reg == MESH_ID);

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
    end else if (advance) begin
      ar_valid_reg <= load;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      ar_id_reg   <= low_id_reg;
      ar_addr_reg <= ar_address;
    end
  end

  // CANCELLED FILLS
  wire                     cancel_valid;
  wire                     cancel_pop;
  wire [    FILL_ID_W-1:0] cancel_id;
  wire [QUEUE_LEVEL_W-1:0] cancel_level;

  atw_fifo #(
      .WIDTH(FILL_ID_W),
      .DEPTH(MAX_READ_BURSTS)
  ) u_cancel_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(cancel),
      .s_ready(cancel_ready),
      .s_data (low_id_reg[FILL_ID_W-1:0]),
      .m_valid(cancel_valid),
      .m_ready(cancel_pop),
      .m_data (cancel_id),
      .level  (cancel_level)
  );

  // ISSUED ADDRESSES
  // Fill addresses are kept per ID. Mesh bursts share one ID and complete in
  // order, so their addresses sit in a ring.
  reg     [   ADDR_W-1:0] fill_address_reg  [0:MAX_READ_BURSTS-1];
  reg     [   ADDR_W-1:0] mesh_address_reg  [0:MAX_READ_BURSTS-1];
  reg     [FILL_ID_W-1:0] mesh_write_reg;
  reg     [FILL_ID_W-1:0] mesh_read_reg;
  reg     [   ADDR_W-1:0] mesh_head_address;
  integer                 slot;

  always @(posedge clk) begin
    if (ar_fire && !ar_mesh) begin
      fill_address_reg[ar_id_reg[FILL_ID_W-1:0]] <= ar_addr_reg;
    end
    if (ar_fire && ar_mesh) begin
      mesh_address_reg[mesh_write_reg] <= ar_addr_reg;
    end
  end

  always @(*) begin
    mesh_head_address = {ADDR_W{1'b0}};
    for (slot = 0; slot < MAX_READ_BURSTS; slot = slot + 1) begin
      if (mesh_read_reg == slot[FILL_ID_W-1:0]) begin
        mesh_head_address = mesh_address_reg[slot];
      end
    end
  end

  // READ DATA
  reg rready_reg;
  reg [BEAT_INDEX_W-1:0] beat_count_reg[0:ID_COUNT-1];
  reg error_seen_reg[0:ID_COUNT-1];

  wire r_fire = m_axi_rvalid && rready_reg;
  wire r_mesh = (m_axi_rid == MESH_ID);
  wire r_error = (m_axi_rresp == RESP_SLVERR) || (m_axi_rresp == RESP_DECERR);
  wire r_done = r_fire && m_axi_rlast;
  wire mesh_done = r_done && r_mesh;
  wire fill_complete = r_done && !r_mesh;

  reg [BEAT_INDEX_W-1:0] r_beat_index;
  reg r_error_seen;
  reg [ADDR_W-1:0] r_fill_address;
  integer id_index;

  always @(*) begin
    r_beat_index = {BEAT_INDEX_W{1'b0}};
    r_error_seen = 1'b0;
    for (id_index = 0; id_index < ID_COUNT; id_index = id_index + 1) begin
      if (m_axi_rid == id_index[ID_W-1:0]) begin
        r_beat_index = beat_count_reg[id_index];
        r_error_seen = error_seen_reg[id_index];
      end
    end
  end

  always @(*) begin
    r_fill_address = {ADDR_W{1'b0}};
    for (id_index = 0; id_index < MAX_READ_BURSTS; id_index = id_index + 1) begin
      if (m_axi_rid == id_index[ID_W-1:0]) begin
        r_fill_address = fill_address_reg[id_index];
      end
    end
  end

  wire burst_error = r_error_seen || r_error;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (id_index = 0; id_index < ID_COUNT; id_index = id_index + 1) begin
        beat_count_reg[id_index] <= {BEAT_INDEX_W{1'b0}};
        error_seen_reg[id_index] <= 1'b0;
      end
    end else if (r_fire) begin
      for (id_index = 0; id_index < ID_COUNT; id_index = id_index + 1) begin
        if (m_axi_rid == id_index[ID_W-1:0]) begin
          beat_count_reg[id_index] <= m_axi_rlast ? {BEAT_INDEX_W{1'b0}} : r_beat_index + 1'b1;
          error_seen_reg[id_index] <= !m_axi_rlast && burst_error;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rready_reg     <= 1'b0;
      mesh_write_reg <= {FILL_ID_W{1'b0}};
      mesh_read_reg  <= {FILL_ID_W{1'b0}};
    end else begin
      rready_reg <= 1'b1;
      if (ar_fire && ar_mesh) begin
        mesh_write_reg <= (mesh_write_reg == LAST_SLOT) ? {FILL_ID_W{1'b0}} : mesh_write_reg + 1'b1;
      end
      if (mesh_done) begin
        mesh_read_reg <= (mesh_read_reg == LAST_SLOT) ? {FILL_ID_W{1'b0}} : mesh_read_reg + 1'b1;
      end
    end
  end

  // BEAT FORWARDING
  reg                    fill_beat_valid_reg;
  reg                    mesh_data_valid_reg;
  reg [   FILL_ID_W-1:0] beat_id_reg;
  reg [BEAT_INDEX_W-1:0] beat_index_reg;
  reg [      DATA_W-1:0] beat_data_reg;
  reg                    beat_error_reg;
  reg                    beat_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_beat_valid_reg <= 1'b0;
      mesh_data_valid_reg <= 1'b0;
    end else begin
      fill_beat_valid_reg <= r_fire && !r_mesh;
      mesh_data_valid_reg <= r_fire && r_mesh;
    end
  end

  always @(posedge clk) begin
    if (r_fire) begin
      beat_id_reg    <= m_axi_rid[FILL_ID_W-1:0];
      beat_index_reg <= r_beat_index;
      beat_data_reg  <= m_axi_rdata;
      beat_error_reg <= r_error;
      beat_last_reg  <= m_axi_rlast;
    end
  end

  // FILL DONE
  // A completion takes the port first. A cancel waits in its queue, which
  // can hold every fill ID at once.
  reg                 done_valid_reg;
  reg [FILL_ID_W-1:0] done_id_reg;
  reg                 done_error_reg;

  assign cancel_pop = cancel_valid && !fill_complete;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= fill_complete || cancel_valid;
    end
  end

  always @(posedge clk) begin
    if (fill_complete) begin
      done_id_reg    <= m_axi_rid[FILL_ID_W-1:0];
      done_error_reg <= burst_error;
    end else if (cancel_valid) begin
      done_id_reg    <= cancel_id;
      done_error_reg <= 1'b0;
    end
  end

  // EVENTS
  reg              ev_read_error_reg;
  reg              ev_read_error_mesh_reg;
  reg [ADDR_W-1:0] ev_read_error_address_reg;
  reg              ev_fill_issued_reg;
  reg              ev_mesh_issued_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_read_error_reg  <= 1'b0;
      ev_fill_issued_reg <= 1'b0;
      ev_mesh_issued_reg <= 1'b0;
    end else begin
      ev_read_error_reg  <= r_done && burst_error;
      ev_fill_issued_reg <= ar_fire && !ar_mesh;
      ev_mesh_issued_reg <= ar_fire && ar_mesh;
    end
  end

  always @(posedge clk) begin
    if (r_done) begin
      ev_read_error_mesh_reg    <= r_mesh;
      ev_read_error_address_reg <= r_mesh ? mesh_head_address : r_fill_address;
    end
  end

  // OUTSTANDING COUNT
  reg [COUNT_W-1:0] outstanding_next;

  always @(*) begin
    outstanding_next = outstanding_reg + {{(COUNT_W - 1) {1'b0}}, take}
        - {{(COUNT_W - 1) {1'b0}}, r_done} - {{(COUNT_W - 1) {1'b0}}, cancel};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {COUNT_W{1'b0}};
      slot_free_reg   <= 1'b0;
    end else begin
      outstanding_reg <= outstanding_next;
      slot_free_reg   <= (outstanding_next < MAX_OUTSTANDING);
    end
  end

  // OUTPUTS
  assign m_axi_arid = ar_id_reg;
  assign m_axi_araddr = ar_addr_reg;
  assign m_axi_arlen = BURST_LEN;
  assign m_axi_arsize = BURST_SIZE;
  assign m_axi_arburst = `ATW_LDC_AXI_BURST_INCR;
  assign m_axi_arcache = `ATW_LDC_AXI_CACHE;
  assign m_axi_arprot = `ATW_LDC_AXI_PROT;
  // Both registers hold their last value at the first edge of a reset, so
  // rst_n gates them to keep the read channels idle at every edge in reset.
  assign m_axi_arvalid = ar_valid_reg && rst_n;
  assign m_axi_rready = rready_reg && rst_n;

  assign mesh_data_valid = mesh_data_valid_reg;
  assign mesh_data = beat_data_reg;
  assign mesh_data_error = beat_error_reg;
  assign mesh_data_last = beat_last_reg;

  assign fill_beat_valid = fill_beat_valid_reg;
  assign fill_beat_id = beat_id_reg;
  assign fill_beat_index = beat_index_reg;
  assign fill_beat_data = beat_data_reg;

  assign fill_done_valid = done_valid_reg;
  assign fill_done_id = done_id_reg;
  assign fill_done_error = done_error_reg;

  assign ev_read_error = ev_read_error_reg;
  assign ev_read_error_mesh = ev_read_error_mesh_reg;
  assign ev_read_error_address = ev_read_error_address_reg;
  assign ev_fill_issued = ev_fill_issued_reg;
  assign ev_mesh_issued = ev_mesh_issued_reg;

  assign fetch_idle = (outstanding_reg == {COUNT_W{1'b0}}) && (queue_level == {QUEUE_LEVEL_W{1'b0}})
      && (cancel_level == {QUEUE_LEVEL_W{1'b0}}) && !done_valid_reg && !fill_beat_valid_reg
      && !mesh_data_valid_reg;

endmodule
