// Formal harness for fill-entry bookkeeping and entry order in atw_tcache.
`include "atw_defines.vh"

module atw_tcache_formal #(
    parameter int AXI_DATA_WIDTH  = 256,
    parameter int MAX_READ_BURSTS = 8,
    parameter int TCACHE_KB       = 16
) (
    input logic clk,

    // Pairs from warp
    input logic                      s_pair_valid,
    input logic                      s_pair_eye,
    input logic [   `ATW_BAND_W-1:0] s_pair_band,
    input logic [   `ATW_TILE_W-1:0] s_pair_tile_x,
    input logic [               4:0] s_pair_px,
    input logic [               4:0] s_pair_py,
    input logic                      s_pair_first_of_eye,
    input logic                      s_pair_last_of_tile,
    input logic                      s_pair_last_of_band,
    input logic [               3:0] s_pair_kind,
    input logic [2*`ATW_COORD_W-1:0] s_pair_x0,
    input logic [2*`ATW_COORD_W-1:0] s_pair_y0,
    input logic [ 2*`ATW_FRAC_W-1:0] s_pair_fx,
    input logic [ 2*`ATW_FRAC_W-1:0] s_pair_fy,
    input logic [               1:0] s_pair_x_clamp,
    input logic [               1:0] s_pair_y_clamp,

    // Fetch
    input logic                               m_fill_ready,
    input logic                               s_beat_valid,
    input logic [$clog2(MAX_READ_BURSTS)-1:0] s_beat_id,
    input logic [                        2:0] s_beat_index,
    input logic [         AXI_DATA_WIDTH-1:0] s_beat_data,
    input logic                               s_beat_error,
    input logic                               s_beat_last,

    // Filter
    input logic m_texel_ready,

    // Entry watched for order
    input logic watch_request
);

  localparam int FILL_ID_W = $clog2(MAX_READ_BURSTS);
  localparam int BEATS = 64 / (AXI_DATA_WIDTH / 8);
  localparam int COUNT_W = 8;
  localparam int ORDER_W = 1 + `ATW_BAND_W + `ATW_TILE_W + 5 + 5 + 2;
  localparam int COORD_LIMIT_W = 7;  // texel coordinates below 128, two tags per set

  // RESET
  logic rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  // DESIGN UNDER PROOF
  logic                      s_pair_ready;
  logic                      m_fill_valid;
  logic [     FILL_ID_W-1:0] m_fill_id;
  logic                      m_fill_eye;
  logic [   `ATW_BAND_W-1:0] m_fill_band;
  logic [   `ATW_LINE_W-1:0] m_fill_lx;
  logic [   `ATW_LINE_W-1:0] m_fill_ly;
  logic                      m_texel_valid;
  logic                      m_texel_eye;
  logic [   `ATW_BAND_W-1:0] m_texel_band;
  logic [   `ATW_TILE_W-1:0] m_texel_tile_x;
  logic [               4:0] m_texel_px;
  logic [               4:0] m_texel_py;
  logic                      m_texel_last_of_tile;
  logic                      m_texel_last_of_band;
  logic [               1:0] m_texel_lane_valid;
  logic [               3:0] m_texel_kind;
  logic [               1:0] m_texel_poison;
  logic [8*`ATW_TEXEL_W-1:0] m_texel_data;
  logic [ 2*`ATW_FRAC_W-1:0] m_texel_fx;
  logic [ 2*`ATW_FRAC_W-1:0] m_texel_fy;

  atw_tcache #(
      .AXI_DATA_WIDTH (AXI_DATA_WIDTH),
      .MAX_READ_BURSTS(MAX_READ_BURSTS),
      .TCACHE_KB      (TCACHE_KB)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_pair_valid        (s_pair_valid),
      .s_pair_ready        (s_pair_ready),
      .s_pair_eye          (s_pair_eye),
      .s_pair_band         (s_pair_band),
      .s_pair_tile_x       (s_pair_tile_x),
      .s_pair_px           (s_pair_px),
      .s_pair_py           (s_pair_py),
      .s_pair_first_of_eye (s_pair_first_of_eye),
      .s_pair_last_of_tile (s_pair_last_of_tile),
      .s_pair_last_of_band (s_pair_last_of_band),
      .s_pair_kind         (s_pair_kind),
      .s_pair_x0           (s_pair_x0),
      .s_pair_y0           (s_pair_y0),
      .s_pair_fx           (s_pair_fx),
      .s_pair_fy           (s_pair_fy),
      .s_pair_x_clamp      (s_pair_x_clamp),
      .s_pair_y_clamp      (s_pair_y_clamp),
      .m_fill_valid        (m_fill_valid),
      .m_fill_ready        (m_fill_ready),
      .m_fill_id           (m_fill_id),
      .m_fill_eye          (m_fill_eye),
      .m_fill_band         (m_fill_band),
      .m_fill_lx           (m_fill_lx),
      .m_fill_ly           (m_fill_ly),
      .s_beat_valid        (s_beat_valid),
      .s_beat_id           (s_beat_id),
      .s_beat_index        (s_beat_index),
      .s_beat_data         (s_beat_data),
      .s_beat_error        (s_beat_error),
      .s_beat_last         (s_beat_last),
      .m_texel_valid       (m_texel_valid),
      .m_texel_ready       (m_texel_ready),
      .m_texel_eye         (m_texel_eye),
      .m_texel_band        (m_texel_band),
      .m_texel_tile_x      (m_texel_tile_x),
      .m_texel_px          (m_texel_px),
      .m_texel_py          (m_texel_py),
      .m_texel_last_of_tile(m_texel_last_of_tile),
      .m_texel_last_of_band(m_texel_last_of_band),
      .m_texel_lane_valid  (m_texel_lane_valid),
      .m_texel_kind        (m_texel_kind),
      .m_texel_poison      (m_texel_poison),
      .m_texel_data        (m_texel_data),
      .m_texel_fx          (m_texel_fx),
      .m_texel_fy          (m_texel_fy)
  );

  // EVENTS
  logic                   entry_fire;
  logic                   fill_fire;
  logic                   texel_fire;
  logic [            3:0] entry_miss;
  logic [4*FILL_ID_W-1:0] entry_fill_id;

  assign entry_fire    = rst_n && dut.entry_valid && dut.entry_ready;
  assign entry_miss    = dut.entry_miss;
  assign entry_fill_id = dut.entry_fill_id;
  assign fill_fire     = rst_n && m_fill_valid && m_fill_ready;
  assign texel_fire    = rst_n && m_texel_valid && m_texel_ready;

  // FILL ENTRY MODEL
  logic [MAX_READ_BURSTS-1:0] busy_reg;
  logic [MAX_READ_BURSTS-1:0] requested_reg;
  logic [MAX_READ_BURSTS-1:0] last_seen_reg;
  logic [MAX_READ_BURSTS-1:0] committed_reg;
  logic [                2:0] beat_count_reg [MAX_READ_BURSTS];
  logic [MAX_READ_BURSTS-1:0] allocate;
  logic                       allocate_twice;
  logic [                4:0] busy_count;

  always_comb begin
    allocate = '0;
    allocate_twice = 1'b0;
    for (int bank = 0; bank < 4; bank++) begin
      if (entry_fire && entry_miss[bank]) begin
        if (busy_reg[entry_fill_id[bank*FILL_ID_W+:FILL_ID_W]]
            || allocate[entry_fill_id[bank*FILL_ID_W+:FILL_ID_W]]) begin
          allocate_twice = 1'b1;
        end
        allocate[entry_fill_id[bank*FILL_ID_W+:FILL_ID_W]] = 1'b1;
      end
    end
    busy_count = '0;
    for (int id = 0; id < MAX_READ_BURSTS; id++) begin
      busy_count = busy_count + 5'(busy_reg[id]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_reg      <= '0;
      requested_reg <= '0;
      last_seen_reg <= '0;
      committed_reg <= '0;
      for (int id = 0; id < MAX_READ_BURSTS; id++) begin
        beat_count_reg[id] <= '0;
      end
    end else begin
      busy_reg <= busy_reg | allocate;
      if (fill_fire) begin
        requested_reg[m_fill_id] <= 1'b1;
      end
      if (s_beat_valid) begin
        beat_count_reg[s_beat_id] <= beat_count_reg[s_beat_id] + 1'b1;
        if (s_beat_last) begin
          last_seen_reg[s_beat_id] <= 1'b1;
        end
      end
      if (dut.commit_valid) begin
        committed_reg[dut.commit_id] <= 1'b1;
      end
      if (dut.free_valid) begin
        busy_reg[dut.free_id]       <= allocate[dut.free_id];
        requested_reg[dut.free_id]  <= 1'b0;
        last_seen_reg[dut.free_id]  <= 1'b0;
        committed_reg[dut.free_id]  <= 1'b0;
        beat_count_reg[dut.free_id] <= '0;
      end
    end
  end

  // ENVIRONMENT
  // Warp holds a pair until it is taken. Fetch sends the beats of a fill in
  // order, only after its request was taken, and never after its last beat.
  localparam int PAIR_W = 1 + `ATW_BAND_W + `ATW_TILE_W + 5 + 5 + 3 + 4 + 4 *
  `ATW_COORD_W
  + 4 * `ATW_FRAC_W + 4;

  logic              pair_hold_reg;
  logic [PAIR_W-1:0] pair_held_reg;
  logic [PAIR_W-1:0] pair_fields;

  assign pair_fields = {
    s_pair_eye,
    s_pair_band,
    s_pair_tile_x,
    s_pair_px,
    s_pair_py,
    s_pair_first_of_eye,
    s_pair_last_of_tile,
    s_pair_last_of_band,
    s_pair_kind,
    s_pair_x0,
    s_pair_y0,
    s_pair_fx,
    s_pair_fy,
    s_pair_x_clamp,
    s_pair_y_clamp
  };

  always_ff @(posedge clk) begin
    pair_hold_reg <= rst_n && s_pair_valid && !s_pair_ready;
    pair_held_reg <= pair_fields;
  end

  always_comb begin
    if (!rst_n) begin
      assume (!s_pair_valid && !s_beat_valid);
    end
    for (int lane = 0; lane < 2; lane++) begin
      assume (s_pair_x0[lane*`ATW_COORD_W+COORD_LIMIT_W+:`ATW_COORD_W-COORD_LIMIT_W] == 0);
      assume (s_pair_y0[lane*`ATW_COORD_W+COORD_LIMIT_W+:`ATW_COORD_W-COORD_LIMIT_W] == 0);
    end
    if (pair_hold_reg) begin
      assume (s_pair_valid && pair_fields == pair_held_reg);
    end
    if (s_beat_valid) begin
      assume (busy_reg[s_beat_id] && requested_reg[s_beat_id] && !last_seen_reg[s_beat_id]);
      assume (s_beat_index == beat_count_reg[s_beat_id]);
      assume (s_beat_last == (beat_count_reg[s_beat_id] == 3'(BEATS - 1)));
    end
  end

  // FILL ENTRY PROPERTIES
  always_comb begin
    if (rst_n) begin
      assert (!allocate_twice);
      assert (busy_count <= MAX_READ_BURSTS);
      assert (dut.u_tag.free_count_reg == 4'(MAX_READ_BURSTS) - 4'(busy_count));
      for (int id = 0; id < MAX_READ_BURSTS; id++) begin
        if (dut.u_data.complete_reg[id]) begin
          assert (busy_reg[id] && last_seen_reg[id]);
        end
      end
      if (fill_fire) begin
        assert (busy_reg[m_fill_id] && !requested_reg[m_fill_id]);
      end
      if (dut.commit_valid) begin
        assert (busy_reg[dut.commit_id] && last_seen_reg[dut.commit_id]);
        assert (!committed_reg[dut.commit_id]);
      end
      if (dut.free_valid) begin
        assert (busy_reg[dut.free_id] && committed_reg[dut.free_id]);
      end
    end
  end

  // ENTRY ORDER
  // One entry, chosen freely, is followed through the queue and the data
  // side. It must leave after exactly the entries that were ahead of it, with
  // the position and lanes it entered with.
  logic [ORDER_W-1:0] entry_order;
  logic [ORDER_W-1:0] texel_order;
  logic [COUNT_W-1:0] in_flight_reg;
  logic               watch_active_reg;
  logic [COUNT_W-1:0] watch_ahead_reg;
  logic [ORDER_W-1:0] watch_order_reg;

  assign entry_order = {
    dut.entry_eye,
    dut.entry_band,
    dut.entry_tile_x,
    dut.entry_px,
    dut.entry_py,
    dut.entry_lane_valid
  };
  assign texel_order = {
    m_texel_eye, m_texel_band, m_texel_tile_x, m_texel_px, m_texel_py, m_texel_lane_valid
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg    <= '0;
      watch_active_reg <= 1'b0;
    end else begin
      in_flight_reg <= in_flight_reg + COUNT_W'(entry_fire) - COUNT_W'(texel_fire);
      if (watch_active_reg && texel_fire) begin
        watch_ahead_reg <= watch_ahead_reg - 1'b1;
        if (watch_ahead_reg == 0) begin
          watch_active_reg <= 1'b0;
        end
      end
      if (!watch_active_reg && watch_request && entry_fire) begin
        watch_active_reg <= 1'b1;
        watch_order_reg  <= entry_order;
        watch_ahead_reg  <= in_flight_reg - COUNT_W'(texel_fire);
      end
    end
  end

  always_comb begin
    if (rst_n && texel_fire) begin
      assert (in_flight_reg != 0);
      if (watch_active_reg && watch_ahead_reg == 0) begin
        assert (texel_order == watch_order_reg);
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (entry_fire && entry_miss[0] && entry_miss[3]);
      cover (dut.free_valid);
      cover (texel_fire && watch_active_reg && watch_ahead_reg == 0);
    end
  end

endmodule
