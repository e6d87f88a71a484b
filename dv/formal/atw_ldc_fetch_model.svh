// Fetch unit in its environment, shared by the corrector's fetch and abort harnesses.

  // The including module declares clk, bus_rst_n, fetch_rst_n, flush and the free inputs of
  // atw_ldc_fetch_formal.

  // WIDTHS
  localparam int ADDR_W = AXI_ADDR_WIDTH;
  localparam int FILL_ID_W = $clog2(MAX_READ_BURSTS);
  localparam int ID_W = FILL_ID_W + 1;
  localparam int IDS = MAX_READ_BURSTS + 1;
  localparam int MESH_ID = MAX_READ_BURSTS;
  localparam int BEATS = 512 / AXI_DATA_WIDTH;
  localparam int PITCH_W = `ATW_LDC_PITCH_W;
  localparam int HALF_W = PITCH_W / 2;
  localparam int ROW_W = `ATW_LDC_LINE_ROW_W;
  localparam int COLUMN_W = `ATW_LDC_LINE_COLUMN_W;
  localparam int WIDE_W = ADDR_W + 2;  // addresses without wrap
  localparam int COUNT_W = 5;

  // ACTIVE CONFIGURATION
  // Loaded only while fetch reports itself idle and no request is offered,
  // and always a set that passes the validation rules, with the mesh given
  // as its rows and 64-byte bursts per row.
  logic [                 ADDR_W-1:0] src_base;
  logic [                PITCH_W-1:0] src_pitch;
  logic [  `ATW_LDC_COORD_W-1:0]      src_width;
  logic [  `ATW_LDC_COORD_W-1:0]      src_height;
  logic [                 ADDR_W-1:0] mesh_base;
  logic [                PITCH_W-1:0] mesh_pitch;
  logic [ `ATW_LDC_MESH_ROW_W-1:0]    mesh_rows;
  logic [`ATW_LDC_MESH_BURST_W-1:0]   mesh_bursts;
  logic                               fetch_idle;

  always_ff @(posedge clk) begin
    if (!bus_rst_n || (cfg_load && fetch_idle && !mesh_req_valid && !fill_req_valid)) begin
      src_base    <= next_src_base;
      src_pitch   <= next_src_pitch;
      src_width   <= next_src_width;
      src_height  <= next_src_height;
      mesh_base   <= next_mesh_base;
      mesh_pitch  <= next_mesh_pitch;
      mesh_rows   <= next_mesh_rows;
      mesh_bursts <= next_mesh_bursts;
    end
  end

  // Rules 3 and 7, that each buffer ends at or below the top of the address
  // space, are left out because their products slow the solver. Addresses
  // are therefore compared modulo the address space, and those two rules
  // are what keep the sum from wrapping.
  function automatic logic valid_set(
      input logic [ADDR_W-1:0] source_base, input logic [PITCH_W-1:0] source_pitch,
      input logic [`ATW_LDC_COORD_W-1:0] width, input logic [`ATW_LDC_COORD_W-1:0] height,
      input logic [ADDR_W-1:0] array_base, input logic [PITCH_W-1:0] array_pitch,
      input logic [`ATW_LDC_MESH_ROW_W-1:0] rows,
      input logic [`ATW_LDC_MESH_BURST_W-1:0] bursts);
    return width >= 1 && width <= 2048 && height >= 1 && height <= 2048
        && source_base[5:0] == 0 && source_pitch[5:0] == 0
        && 32'(source_pitch) >= 64 * ((32'(width) + 15) >> 4)
        && rows >= 2 && rows <= 129 && bursts >= 1 && bursts <= 33
        && array_base[5:0] == 0 && array_pitch[5:0] == 0
        && 32'(array_pitch) >= 64 * 32'(bursts);
  endfunction

  // DESIGN UNDER PROOF
  logic                      mesh_req_ready;
  logic                      mesh_data_valid;
  logic [AXI_DATA_WIDTH-1:0] mesh_data;
  logic                      mesh_data_error;
  logic                      mesh_data_last;
  logic                      fill_req_ready;
  logic                      fill_beat_valid;
  logic [     FILL_ID_W-1:0] fill_beat_id;
  logic [`ATW_LDC_BEAT_W-1:0] fill_beat_index;
  logic [AXI_DATA_WIDTH-1:0] fill_beat_data;
  logic                      fill_done_valid;
  logic [     FILL_ID_W-1:0] fill_done_id;
  logic                      fill_done_error;
  logic [          ID_W-1:0] m_axi_arid;
  logic [        ADDR_W-1:0] m_axi_araddr;
  logic [               7:0] m_axi_arlen;
  logic [               2:0] m_axi_arsize;
  logic [               1:0] m_axi_arburst;
  logic [               3:0] m_axi_arcache;
  logic [               2:0] m_axi_arprot;
  logic                      m_axi_arvalid;
  logic                      m_axi_rready;
  logic                      m_axi_rlast;
  logic                      ev_read_error;
  logic                      ev_read_error_mesh;
  logic [        ADDR_W-1:0] ev_read_error_address;
  logic                      ev_fill_issued;
  logic                      ev_mesh_issued;

  atw_ldc_fetch #(
      .AXI_DATA_WIDTH (AXI_DATA_WIDTH),
      .AXI_ADDR_WIDTH (AXI_ADDR_WIDTH),
      .MAX_READ_BURSTS(MAX_READ_BURSTS)
  ) u_fetch (
      .clk                  (clk),
      .rst_n                (fetch_rst_n),
      .cfg_src_base         (src_base),
      .cfg_src_pitch        (src_pitch),
      .cfg_mesh_base        (mesh_base),
      .cfg_mesh_pitch       (mesh_pitch),
      .flush                (flush),
      .mesh_req_valid       (mesh_req_valid),
      .mesh_req_ready       (mesh_req_ready),
      .mesh_req_row         (mesh_req_row),
      .mesh_req_burst       (mesh_req_burst),
      .mesh_data_valid      (mesh_data_valid),
      .mesh_data            (mesh_data),
      .mesh_data_error      (mesh_data_error),
      .mesh_data_last       (mesh_data_last),
      .fill_req_valid       (fill_req_valid),
      .fill_req_ready       (fill_req_ready),
      .fill_req_id          (fill_req_id),
      .fill_req_row         (fill_req_row),
      .fill_req_column      (fill_req_column),
      .fill_beat_valid      (fill_beat_valid),
      .fill_beat_id         (fill_beat_id),
      .fill_beat_index      (fill_beat_index),
      .fill_beat_data       (fill_beat_data),
      .fill_done_valid      (fill_done_valid),
      .fill_done_id         (fill_done_id),
      .fill_done_error      (fill_done_error),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_arcache        (m_axi_arcache),
      .m_axi_arprot         (m_axi_arprot),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .ev_read_error        (ev_read_error),
      .ev_read_error_mesh   (ev_read_error_mesh),
      .ev_read_error_address(ev_read_error_address),
      .ev_fill_issued       (ev_fill_issued),
      .ev_mesh_issued       (ev_mesh_issued),
      .fetch_idle           (fetch_idle)
  );

  // READ MODEL
  // Reads per ID from AR to the last beat, and fill requests from their
  // handshake to their fill done.
  logic                       ar_fire;
  logic                       r_fire;
  logic                       fill_take;
  logic [                3:0] id_reads        [IDS];
  logic [                2:0] beat_count      [IDS];
  logic [MAX_READ_BURSTS-1:0] fill_pending;
  logic [        COUNT_W-1:0] reads;
  logic [                2:0] r_beat_count;
  logic [                3:0] r_id_reads;

  assign ar_fire     = bus_rst_n && m_axi_arvalid && m_axi_arready;
  assign r_fire      = bus_rst_n && m_axi_rvalid && m_axi_rready;
  assign fill_take   = fetch_rst_n && fill_req_valid && fill_req_ready;
  assign m_axi_rlast = (r_beat_count == 3'(BEATS - 1));

  always_comb begin
    r_beat_count = '0;
    r_id_reads   = '0;
    for (int id = 0; id < IDS; id++) begin
      if (m_axi_rid == ID_W'(id)) begin
        r_beat_count = beat_count[id];
        r_id_reads   = id_reads[id];
      end
    end
  end

  // The bus model follows the bus's own reset, and the fill requests the
  // reset of fetch and the cache.
  always_ff @(posedge clk) begin
    if (!bus_rst_n) begin
      reads <= '0;
      for (int id = 0; id < IDS; id++) begin
        id_reads[id]   <= '0;
        beat_count[id] <= '0;
      end
    end else begin
      reads <= reads + COUNT_W'(ar_fire) - COUNT_W'(r_fire && m_axi_rlast);
      for (int id = 0; id < IDS; id++) begin
        id_reads[id] <= id_reads[id] + 4'(ar_fire && m_axi_arid == ID_W'(id))
            - 4'(r_fire && m_axi_rlast && m_axi_rid == ID_W'(id));
        if (r_fire && m_axi_rid == ID_W'(id)) begin
          beat_count[id] <= m_axi_rlast ? 3'd0 : beat_count[id] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!fetch_rst_n) begin
      fill_pending <= '0;
    end else begin
      if (fill_take) fill_pending[fill_req_id] <= 1'b1;
      if (fill_done_valid) fill_pending[fill_done_id] <= 1'b0;
    end
  end

  // REQUEST MODEL
  // The row and column of each fill request, by ID
  logic [   ROW_W-1:0] fill_row    [MAX_READ_BURSTS];
  logic [COLUMN_W-1:0] fill_column [MAX_READ_BURSTS];

  always_ff @(posedge clk) begin
    if (fill_take) begin
      fill_row[fill_req_id]    <= fill_req_row;
      fill_column[fill_req_id] <= fill_req_column;
    end
  end

  // ADDRESS PIPELINE MODEL
  // The operands of each request follow it through the unit's address
  // stages, and the harness forms row times pitch from its own halves of the
  // pitch, beside the unit's products. That sum equals the product of the
  // whole pitch, but the solvers could not match the two within minutes.
  localparam int PARTIAL_W = ROW_W + HALF_W;
  localparam int OFFSET_W = PARTIAL_W + HALF_W;

  typedef struct packed {
    logic [ROW_W-1:0]     row;
    logic [COLUMN_W-1:0]  column;
    logic [ADDR_W-1:0]    base;
    logic [PITCH_W-1:0]   pitch;
    logic [PARTIAL_W-1:0] low;
    logic [PARTIAL_W-1:0] high;
  } operands_t;

  operands_t product_stage;
  operands_t offset_stage;
  operands_t low_stage;
  operands_t ar_stage;

  always_ff @(posedge clk) begin
    if (u_fetch.advance) begin
      product_stage.row    <= u_fetch.select_row_reg;
      product_stage.column <= u_fetch.select_column_reg;
      product_stage.base   <= u_fetch.select_base_reg;
      product_stage.pitch  <= u_fetch.select_pitch_reg;
      product_stage.low    <= PARTIAL_W'(u_fetch.select_row_reg)
          * PARTIAL_W'(u_fetch.select_pitch_reg[HALF_W-1:0]);
      product_stage.high   <= PARTIAL_W'(u_fetch.select_row_reg)
          * PARTIAL_W'(u_fetch.select_pitch_reg[PITCH_W-1:HALF_W]);
      offset_stage         <= product_stage;
      low_stage            <= offset_stage;
    end
    if (u_fetch.load) begin
      ar_stage <= low_stage;
    end
  end

  logic [ADDR_W-1:0] ar_expected;

  assign ar_expected = ar_stage.base + ADDR_W'(stage_offset(ar_stage));

  // Row times pitch plus the line offset fits the unit's OFFSET_W bits for
  // every row, pitch and column that the fields can hold.
  operands_t lemma;

  always_comb begin
    lemma        = '0;
    lemma.row    = lemma_row;
    lemma.pitch  = lemma_pitch;
    lemma.column = lemma_column;
    lemma.low    = PARTIAL_W'(lemma_row) * PARTIAL_W'(lemma_pitch[HALF_W-1:0]);
    lemma.high   = PARTIAL_W'(lemma_row) * PARTIAL_W'(lemma_pitch[PITCH_W-1:HALF_W]);
    assert ((WIDE_W'(lemma.high) << HALF_W) + WIDE_W'(lemma.low) + (WIDE_W'(lemma.column) << 6)
        < (WIDE_W'(1) << OFFSET_W));
  end

  logic [FILL_ID_W-1:0] ar_fill_id;

  assign ar_fill_id = m_axi_arid[FILL_ID_W-1:0];

  // ENVIRONMENT
  // Requests stay inside the active set: a fill only for a source row below
  // the height and a 16-texel column that holds texels, a mesh burst only
  // for a mesh row of the array and a burst of the row. The cache reuses a
  // fill ID only after its fill done. The slave answers only IDs with a read
  // in flight, in whole bursts, and holds a beat until RREADY.
  logic                      r_hold;
  logic [          ID_W-1:0] r_id_held;
  logic [AXI_DATA_WIDTH-1:0] r_data_held;
  logic [               1:0] r_resp_held;

  always_ff @(posedge clk) begin
    r_hold      <= bus_rst_n && m_axi_rvalid && !m_axi_rready;
    r_id_held   <= m_axi_rid;
    r_data_held <= m_axi_rdata;
    r_resp_held <= m_axi_rresp;
  end

  always_comb begin
    assume (valid_set(
        src_base, src_pitch, src_width, src_height, mesh_base, mesh_pitch, mesh_rows, mesh_bursts
    ));
    if (!bus_rst_n) begin
      assume (!m_axi_rvalid);
    end
    if (!fetch_rst_n) begin
      assume (!fill_req_valid && !mesh_req_valid);
    end
    if (fill_req_valid) begin
      assume (!fill_pending[fill_req_id]);
      assume (32'(fill_req_row) < 32'(src_height));
      assume (32'(fill_req_column) < (32'(src_width) + 15) >> 4);
    end
    if (mesh_req_valid) begin
      assume (mesh_req_row < mesh_rows && mesh_req_burst < mesh_bursts);
    end
    if (m_axi_rvalid) begin
      assume (int'(m_axi_rid) < IDS && r_id_reads != 0);
    end
    if (r_hold) begin
      assume (m_axi_rvalid && m_axi_rid == r_id_held && m_axi_rdata == r_data_held
          && m_axi_rresp == r_resp_held);
    end
  end

  // INDUCTION INVARIANTS
  // Each open fill ID sits in exactly one place between its request and its
  // fill done, each place holds the request's operands, and the unit's
  // stages, products and sums agree with the model.
  localparam int ENTRY_COLUMN_LSB = 0;
  localparam int ENTRY_ROW_LSB = COLUMN_W;
  localparam int ENTRY_ID_LSB = COLUMN_W + ROW_W;

  logic running;
  logic [5:0] id_places[MAX_READ_BURSTS];  // wide enough not to wrap
  logic [3:0] stages_busy;
  logic [MAX_READ_BURSTS-1:0] fill_entry_live;
  logic [MAX_READ_BURSTS-1:0] cancel_entry_live;
  logic [      FILL_ID_W-1:0] fill_entry_age;  // entries ahead of it in its queue
  logic [      FILL_ID_W-1:0] cancel_entry_age;

  always_ff @(posedge clk) running <= fetch_rst_n;

  // The unit keeps row times pitch plus the line offset in OFFSET_W bits, as
  // the model does here. The lemma below shows that no row, pitch and column
  // of the interface's ranges overflows them.
  function automatic logic [OFFSET_W-1:0] stage_offset(input operands_t stage);
    return (OFFSET_W'(stage.high) << HALF_W) + OFFSET_W'(stage.low)
        + (OFFSET_W'(stage.column) << 6);
  endfunction

  function automatic logic fill_operands(input logic [ID_W-1:0] id, input operands_t stage);
    return id < ID_W'(MAX_READ_BURSTS) && stage.row == fill_row[id[FILL_ID_W-1:0]]
        && stage.column == fill_column[id[FILL_ID_W-1:0]] && stage.base == src_base
        && stage.pitch == src_pitch;
  endfunction

  function automatic logic mesh_operands(input logic [ID_W-1:0] id, input operands_t stage);
    return id == ID_W'(MESH_ID) && stage.row < ROW_W'(mesh_rows)
        && stage.column < COLUMN_W'(mesh_bursts) && stage.base == mesh_base
        && stage.pitch == mesh_pitch;
  endfunction

  operands_t select_stage;

  always_comb begin
    select_stage        = '0;
    select_stage.row    = u_fetch.select_row_reg;
    select_stage.column = u_fetch.select_column_reg;
    select_stage.base   = u_fetch.select_base_reg;
    select_stage.pitch  = u_fetch.select_pitch_reg;
  end

  function automatic logic [3:0] queued_fills(input logic [FILL_ID_W-1:0] id);
    logic [3:0] count;
    count = '0;
    for (int entry = 0; entry < MAX_READ_BURSTS; entry++) begin
      count = count + 4'(fill_entry_live[entry]
          && u_fetch.u_fill_queue.storage[entry][ENTRY_ID_LSB+:FILL_ID_W] == id);
    end
    return count;
  endfunction

  function automatic logic [3:0] queued_cancels(input logic [FILL_ID_W-1:0] id);
    logic [3:0] count;
    count = '0;
    for (int entry = 0; entry < MAX_READ_BURSTS; entry++) begin
      count = count + 4'(cancel_entry_live[entry] && u_fetch.u_cancel_queue.storage[entry] == id);
    end
    return count;
  endfunction

  logic [COUNT_W-1:0] reads_total;

  always_comb begin
    reads_total = '0;
    for (int id = 0; id < IDS; id++) begin
      reads_total = reads_total + COUNT_W'(id_reads[id]);
    end
  end

  always_comb begin
    stages_busy = 4'(u_fetch.select_valid_reg) + 4'(u_fetch.product_valid_reg)
        + 4'(u_fetch.offset_valid_reg)
        + 4'(u_fetch.low_valid_reg);
    for (int entry = 0; entry < MAX_READ_BURSTS; entry++) begin
      fill_entry_age = FILL_ID_W'(entry) - u_fetch.u_fill_queue.read_pointer_reg;
      cancel_entry_age = FILL_ID_W'(entry) - u_fetch.u_cancel_queue.read_pointer_reg;
      fill_entry_live[entry] = 32'(fill_entry_age) < 32'(u_fetch.u_fill_queue.level_reg);
      cancel_entry_live[entry] = 32'(cancel_entry_age) < 32'(u_fetch.u_cancel_queue.level_reg);
    end
    for (int id = 0; id < MAX_READ_BURSTS; id++) begin
      id_places[id] = 6'(id_reads[id]) + 6'(queued_fills(FILL_ID_W'(id)))
          + 6'(queued_cancels(FILL_ID_W'(id)))
          + 6'(u_fetch.select_valid_reg && u_fetch.select_id_reg == ID_W'(id))
          + 6'(u_fetch.product_valid_reg && u_fetch.product_id_reg == ID_W'(id))
          + 6'(u_fetch.offset_valid_reg && u_fetch.offset_id_reg == ID_W'(id))
          + 6'(u_fetch.low_valid_reg && u_fetch.low_id_reg == ID_W'(id))
          + 6'(u_fetch.ar_valid_reg && u_fetch.ar_id_reg == ID_W'(id))
          + 6'(u_fetch.done_valid_reg && u_fetch.done_id_reg == FILL_ID_W'(id));
    end
  end

  always_comb begin
    if (bus_rst_n) begin
      // Bookkeeping of the bus
      assert (reads_total == reads);
      for (int id = 0; id < IDS; id++) begin
        assert (beat_count[id] < BEATS);
        if (id_reads[id] == 0) assert (beat_count[id] == 0);
      end
      for (int id = 0; id < MAX_READ_BURSTS; id++) begin
        assert (id_reads[id] <= 1);
      end
    end
    if (fetch_rst_n) begin
      // Bookkeeping of the unit
      assert (running || (reads == 0 && fill_pending == 0 && u_fetch.outstanding_reg == 0
          && stages_busy == 0 && !u_fetch.ar_valid_reg && u_fetch.u_fill_queue.level_reg == 0
          && u_fetch.u_cancel_queue.level_reg == 0 && !u_fetch.done_valid_reg));
      assert (32'(u_fetch.outstanding_reg)
          == 32'(stages_busy) + 32'(u_fetch.ar_valid_reg) + 32'(reads));
      assert (int'(u_fetch.outstanding_reg) <= MAX_READ_BURSTS);
      assert (u_fetch.slot_free_reg
          == (running && int'(u_fetch.outstanding_reg) < MAX_READ_BURSTS));
      assert (u_fetch.rready_reg == running);
      assert (u_fetch.u_fill_queue.s_ready_reg
          == (running && int'(u_fetch.u_fill_queue.level_reg) != MAX_READ_BURSTS));
      assert (u_fetch.u_fill_queue.m_valid_reg == (u_fetch.u_fill_queue.level_reg != 0));
      assert (u_fetch.u_fill_queue.write_pointer_reg
          == u_fetch.u_fill_queue.read_pointer_reg + FILL_ID_W'(u_fetch.u_fill_queue.level_reg));
      assert (int'(u_fetch.u_fill_queue.level_reg) <= MAX_READ_BURSTS);
      assert (u_fetch.u_cancel_queue.s_ready_reg
          == (running && int'(u_fetch.u_cancel_queue.level_reg) != MAX_READ_BURSTS));
      assert (u_fetch.u_cancel_queue.m_valid_reg == (u_fetch.u_cancel_queue.level_reg != 0));
      assert (u_fetch.u_cancel_queue.write_pointer_reg
          == u_fetch.u_cancel_queue.read_pointer_reg
             + FILL_ID_W'(u_fetch.u_cancel_queue.level_reg));
      assert (int'(u_fetch.u_cancel_queue.level_reg) < MAX_READ_BURSTS);
      assert (!fetch_idle
          || (stages_busy == 0 && !u_fetch.ar_valid_reg && reads == 0 && fill_pending == 0));
      for (int id = 0; id < MAX_READ_BURSTS; id++) begin
        assert (id_places[id] == 6'(fill_pending[id]));
      end
      for (int id = 0; id < IDS; id++) begin
        assert (u_fetch.beat_count_reg[id] == beat_count[id]);
      end

      // Operands of the queued fills
      for (int entry = 0; entry < MAX_READ_BURSTS; entry++) begin
        if (fill_entry_live[entry]) begin
          assert (u_fetch.u_fill_queue.storage[entry][ENTRY_ROW_LSB+:ROW_W]
              == fill_row[u_fetch.u_fill_queue.storage[entry][ENTRY_ID_LSB+:FILL_ID_W]]);
          assert (u_fetch.u_fill_queue.storage[entry][ENTRY_COLUMN_LSB+:COLUMN_W]
              == fill_column[u_fetch.u_fill_queue.storage[entry][ENTRY_ID_LSB+:FILL_ID_W]]);
        end
      end
      for (int id = 0; id < MAX_READ_BURSTS; id++) begin
        if (fill_pending[id]) begin
          assert (32'(fill_row[id]) < 32'(src_height));
          assert (32'(fill_column[id]) < (32'(src_width) + 15) >> 4);
        end
      end

      // Operands and sums of the address stages
      if (u_fetch.select_valid_reg) begin
        assert (u_fetch.select_mesh_reg == (u_fetch.select_id_reg == ID_W'(MESH_ID)));
        if (u_fetch.select_mesh_reg) assert (mesh_operands(u_fetch.select_id_reg, select_stage));
        else assert (fill_operands(u_fetch.select_id_reg, select_stage));
      end
      if (u_fetch.product_valid_reg) begin
        assert (u_fetch.product_mesh_reg == (u_fetch.product_id_reg == ID_W'(MESH_ID)));
        if (u_fetch.product_mesh_reg) assert (mesh_operands(u_fetch.product_id_reg, product_stage));
        else assert (fill_operands(u_fetch.product_id_reg, product_stage));
        assert (u_fetch.product_low_reg == product_stage.low
            && u_fetch.product_high_reg == product_stage.high);
        assert (product_stage.low[5:0] == 6'd0);
        assert (u_fetch.product_column_reg == product_stage.column);
        assert (u_fetch.product_base_reg == product_stage.base);
      end
      if (u_fetch.offset_valid_reg) begin
        assert (u_fetch.offset_mesh_reg == (u_fetch.offset_id_reg == ID_W'(MESH_ID)));
        if (u_fetch.offset_mesh_reg) assert (mesh_operands(u_fetch.offset_id_reg, offset_stage));
        else assert (fill_operands(u_fetch.offset_id_reg, offset_stage));
        assert (u_fetch.offset_reg == stage_offset(offset_stage));
        assert (offset_stage.low[5:0] == 6'd0);
        assert (u_fetch.offset_base_reg == offset_stage.base);
      end
      if (u_fetch.low_valid_reg) begin
        assert (u_fetch.low_mesh_reg == (u_fetch.low_id_reg == ID_W'(MESH_ID)));
        if (u_fetch.low_mesh_reg) assert (mesh_operands(u_fetch.low_id_reg, low_stage));
        else assert (fill_operands(u_fetch.low_id_reg, low_stage));
        assert (u_fetch.ar_address == low_stage.base + ADDR_W'(stage_offset(low_stage)));
        assert (low_stage.low[5:0] == 6'd0);
      end
      if (u_fetch.ar_valid_reg) begin
        if (u_fetch.ar_id_reg == ID_W'(MESH_ID)) begin
          assert (mesh_operands(u_fetch.ar_id_reg, ar_stage));
        end else begin
          assert (fill_operands(u_fetch.ar_id_reg, ar_stage));
        end
        assert (ar_stage.low[5:0] == 6'd0);
      end
    end
  end
