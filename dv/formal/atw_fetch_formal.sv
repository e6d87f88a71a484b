// Formal harness for the AXI read bound and ARID use in atw_fetch.
`include "atw_defines.vh"

module atw_fetch_formal #(
    parameter int AXI_DATA_WIDTH  = 256,
    parameter int AXI_ADDR_WIDTH  = 32,
    parameter int MAX_READ_BURSTS = 8
) (
    input logic clk,
    input logic drain_request,

    // Configuration
    input logic [2*AXI_ADDR_WIDTH-1:0] cfg_src_base,
    input logic [  2*`ATW_PITCH_W-1:0] cfg_src_pitch,

    // Plane records and fills
    input logic                               s_plane_valid,
    input logic [         AXI_ADDR_WIDTH-1:0] s_plane_addr,
    input logic [            `ATW_BAND_W-1:0] s_plane_band,
    input logic                               m_record_ready,
    input logic                               s_fill_valid,
    input logic [$clog2(MAX_READ_BURSTS)-1:0] s_fill_id,
    input logic                               s_fill_eye,
    input logic [            `ATW_BAND_W-1:0] s_fill_band,
    input logic [            `ATW_LINE_W-1:0] s_fill_lx,
    input logic [            `ATW_LINE_W-1:0] s_fill_ly,

    // AXI read slave
    input logic                             m_axi_arready,
    input logic [$clog2(MAX_READ_BURSTS):0] m_axi_rid,
    input logic [       AXI_DATA_WIDTH-1:0] m_axi_rdata,
    input logic [                      1:0] m_axi_rresp,
    input logic                             m_axi_rvalid
);

  localparam int FILL_ID_W = $clog2(MAX_READ_BURSTS);
  localparam int ID_W = FILL_ID_W + 1;
  localparam int IDS = MAX_READ_BURSTS + 1;
  localparam int PLANE_ID = MAX_READ_BURSTS;
  localparam int BEATS = 512 / AXI_DATA_WIDTH;
  localparam int COUNT_W = 6;

  // RESET
  logic rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  logic running_reg = 1'b0;

  always @(posedge clk) running_reg <= rst_n;

  // DESIGN UNDER PROOF
  logic                      s_plane_ready;
  logic                      m_record_valid;
  logic [             127:0] m_record_data;
  logic                      m_record_error;
  logic                      s_fill_ready;
  logic                      m_beat_valid;
  logic [     FILL_ID_W-1:0] m_beat_id;
  logic [               2:0] m_beat_index;
  logic [AXI_DATA_WIDTH-1:0] m_beat_data;
  logic                      m_beat_error;
  logic                      m_beat_last;
  logic [          ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_WIDTH-1:0] m_axi_araddr;
  logic [               7:0] m_axi_arlen;
  logic [               2:0] m_axi_arsize;
  logic [               1:0] m_axi_arburst;
  logic [               3:0] m_axi_arcache;
  logic [               2:0] m_axi_arprot;
  logic                      m_axi_arvalid;
  logic                      m_axi_rready;
  logic                      m_axi_rlast;
  logic                      reads_idle;
  logic                      ev_read_error;
  logic [AXI_ADDR_WIDTH-1:0] ev_read_error_addr;
  logic [   `ATW_BAND_W-1:0] ev_read_error_band;

  atw_fetch #(
      .AXI_DATA_WIDTH (AXI_DATA_WIDTH),
      .AXI_ADDR_WIDTH (AXI_ADDR_WIDTH),
      .MAX_READ_BURSTS(MAX_READ_BURSTS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .drain_request     (drain_request),
      .cfg_src_base      (cfg_src_base),
      .cfg_src_pitch     (cfg_src_pitch),
      .s_plane_valid     (s_plane_valid),
      .s_plane_ready     (s_plane_ready),
      .s_plane_addr      (s_plane_addr),
      .s_plane_band      (s_plane_band),
      .m_record_valid    (m_record_valid),
      .m_record_ready    (m_record_ready),
      .m_record_data     (m_record_data),
      .m_record_error    (m_record_error),
      .s_fill_valid      (s_fill_valid),
      .s_fill_ready      (s_fill_ready),
      .s_fill_id         (s_fill_id),
      .s_fill_eye        (s_fill_eye),
      .s_fill_band       (s_fill_band),
      .s_fill_lx         (s_fill_lx),
      .s_fill_ly         (s_fill_ly),
      .m_beat_valid      (m_beat_valid),
      .m_beat_id         (m_beat_id),
      .m_beat_index      (m_beat_index),
      .m_beat_data       (m_beat_data),
      .m_beat_error      (m_beat_error),
      .m_beat_last       (m_beat_last),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .reads_idle        (reads_idle),
      .ev_read_error     (ev_read_error),
      .ev_read_error_addr(ev_read_error_addr),
      .ev_read_error_band(ev_read_error_band)
  );

  // READ MODEL
  // Reads on AXI per ID, from AR to the last beat, and fills per fill index,
  // from the request to the last beat handed to the cache.
  logic                       ar_fire;
  logic                       r_fire;
  logic                       fill_fire;
  logic [                2:0] id_reads_reg    [IDS];
  logic [                2:0] beat_count_reg  [IDS];
  logic [MAX_READ_BURSTS-1:0] fill_open_reg;
  logic [        COUNT_W-1:0] reads_reg;
  logic [        COUNT_W-1:0] presented_reads;
  logic [                2:0] r_beat_count;
  logic [                2:0] r_id_reads;

  assign ar_fire         = rst_n && m_axi_arvalid && m_axi_arready;
  assign r_fire          = rst_n && m_axi_rvalid && m_axi_rready;
  assign fill_fire       = rst_n && s_fill_valid && s_fill_ready;
  assign m_axi_rlast     = (r_beat_count == 3'(BEATS - 1));
  assign presented_reads = reads_reg + COUNT_W'(m_axi_arvalid);

  always_comb begin
    r_beat_count = '0;
    r_id_reads   = '0;
    for (int id = 0; id < IDS; id++) begin
      if (m_axi_rid == ID_W'(id)) begin
        r_beat_count = beat_count_reg[id];
        r_id_reads   = id_reads_reg[id];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_reg     <= '0;
      fill_open_reg <= '0;
      for (int id = 0; id < IDS; id++) begin
        id_reads_reg[id]   <= '0;
        beat_count_reg[id] <= '0;
      end
    end else begin
      reads_reg <= reads_reg + COUNT_W'(ar_fire) - COUNT_W'(r_fire && m_axi_rlast);
      for (int id = 0; id < IDS; id++) begin
        id_reads_reg[id] <= id_reads_reg[id] + 3'(ar_fire && m_axi_arid == ID_W'(id))
            - 3'(r_fire && m_axi_rlast && m_axi_rid == ID_W'(id));
        if (r_fire && m_axi_rid == ID_W'(id)) begin
          beat_count_reg[id] <= m_axi_rlast ? 3'd0 : beat_count_reg[id] + 1'b1;
        end
      end
      if (fill_fire) begin
        fill_open_reg[s_fill_id] <= 1'b1;
      end
      if (m_beat_valid && m_beat_last) begin
        fill_open_reg[m_beat_id] <= 1'b0;
      end
    end
  end

  // ENVIRONMENT
  // The slave answers only IDs with a read in flight, in whole bursts, and
  // holds a beat until RREADY. The cache reuses a fill index only after the
  // last beat of its previous fill has reached it.
  logic                      r_hold_reg;
  logic [          ID_W-1:0] r_id_held_reg;
  logic [AXI_DATA_WIDTH-1:0] r_data_held_reg;
  logic [               1:0] r_resp_held_reg;

  always_ff @(posedge clk) begin
    r_hold_reg      <= rst_n && m_axi_rvalid && !m_axi_rready;
    r_id_held_reg   <= m_axi_rid;
    r_data_held_reg <= m_axi_rdata;
    r_resp_held_reg <= m_axi_rresp;
  end

  always_comb begin
    if (!rst_n) begin
      assume (!m_axi_rvalid && !s_fill_valid && !s_plane_valid);
    end
    if (m_axi_rvalid) begin
      assume (int'(m_axi_rid) < IDS && r_id_reads != 0);
    end
    if (r_hold_reg) begin
      assume (m_axi_rvalid && m_axi_rid == r_id_held_reg && m_axi_rdata == r_data_held_reg
          && m_axi_rresp == r_resp_held_reg);
    end
    if (s_fill_valid) begin
      assume (!fill_open_reg[s_fill_id]);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      assert (presented_reads <= MAX_READ_BURSTS);
      assert (dut.outstanding_reg == 4'(presented_reads));
      if (ar_fire && m_axi_arid != ID_W'(PLANE_ID)) begin
        assert (int'(m_axi_arid) < MAX_READ_BURSTS);
      end
      for (int id = 0; id < MAX_READ_BURSTS; id++) begin
        assert (id_reads_reg[id] <= 1);
        if (ar_fire && m_axi_arid == ID_W'(id)) begin
          assert (id_reads_reg[id] == 0);
        end
      end
      assert (id_reads_reg[PLANE_ID] <= 2);
    end
  end

  // INDUCTION INVARIANTS
  // An open fill index sits in exactly one place on its way from the request
  // to its last beat, and a closed one in none.
  localparam int ENTRY_ID_LSB = 2 * `ATW_LINE_W + `ATW_BAND_W + 1;

  logic [3:0] id_places[MAX_READ_BURSTS];
  logic [2:0] plane_places;

  logic [COUNT_W-1:0] reads_total;

  always_comb begin
    reads_total = '0;
    for (int id = 0; id < IDS; id++) begin
      reads_total = reads_total + COUNT_W'(id_reads_reg[id]);
    end
    plane_places = id_reads_reg[PLANE_ID] + 3'(dut.ar_valid_reg && dut.ar_id_reg == ID_W'(PLANE_ID));
    for (int id = 0; id < MAX_READ_BURSTS; id++) begin
      id_places[id] = 4'(id_reads_reg[id])
          + 4'(dut.u_fill_skid.m_valid_reg
               && dut.u_fill_skid.m_data_reg[ENTRY_ID_LSB+:FILL_ID_W] == FILL_ID_W'(id))
          + 4'(dut.u_fill_skid.skid_valid_reg
               && dut.u_fill_skid.skid_data_reg[ENTRY_ID_LSB+:FILL_ID_W] == FILL_ID_W'(id))
          + 4'(dut.stage1_valid_reg && dut.stage1_id_reg == FILL_ID_W'(id))
          + 4'(dut.stage2_valid_reg && dut.stage2_id_reg == FILL_ID_W'(id))
          + 4'(dut.stage3_valid_reg && dut.stage3_id_reg == FILL_ID_W'(id))
          + 4'(dut.stage4_valid_reg && dut.stage4_id_reg == FILL_ID_W'(id))
          + 4'(dut.ar_valid_reg && dut.ar_id_reg == ID_W'(id))
          + 4'(m_beat_valid && m_beat_last && m_beat_id == FILL_ID_W'(id));
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!dut.ar_valid_reg || int'(dut.ar_id_reg) <= PLANE_ID);
      assert (plane_places == 3'(dut.u_plane_table.level_reg));
      assert (reads_total == reads_reg);
      assert (dut.u_plane_table.level_reg <= 2);
      assert (dut.u_plane_table.m_valid_reg == (dut.u_plane_table.level_reg != 0));
      assert (dut.u_plane_table.s_ready_reg == (running_reg && dut.u_plane_table.level_reg != 2));
      assert (dut.u_fill_skid.s_ready_reg == (running_reg && !dut.u_fill_skid.skid_valid_reg));
      assert (dut.u_plane_skid.s_ready_reg == (running_reg && !dut.u_plane_skid.skid_valid_reg));
      assert (!dut.u_fill_skid.skid_valid_reg || dut.u_fill_skid.m_valid_reg);
      assert (running_reg || (reads_reg == 0 && fill_open_reg == 0));
      for (int id = 0; id < MAX_READ_BURSTS; id++) begin
        assert (id_places[id] == 4'(fill_open_reg[id]));
      end
      for (int id = 0; id < IDS; id++) begin
        assert (dut.beat_count_reg[id] == beat_count_reg[id]);
        assert (beat_count_reg[id] < BEATS);
        if (id_reads_reg[id] == 0) begin
          assert (beat_count_reg[id] == 0);
        end
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (presented_reads == MAX_READ_BURSTS);
      cover (m_beat_valid && m_beat_last);
      cover (m_record_valid && m_record_ready);
    end
  end

endmodule
