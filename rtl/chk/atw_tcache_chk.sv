// Bound checker for atw_tcache handshakes, fill-entry life cycle and entry order.
`include "atw_defines.vh"

module atw_tcache_chk #(
    parameter int MAX_READ_BURSTS = 32,
    parameter int FILL_ID_W = 5,
    parameter int QUEUE_DEPTH = 256,
    parameter int QUEUE_LEVEL_W = 9,
    parameter int REQUEST_COUNT_W = 6
) (
    input logic clk,
    input logic rst_n,

    input logic                      s_pair_valid,
    input logic                      s_pair_ready,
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

    input logic                   m_fill_valid,
    input logic                   m_fill_ready,
    input logic [  FILL_ID_W-1:0] m_fill_id,
    input logic                   m_fill_eye,
    input logic [`ATW_BAND_W-1:0] m_fill_band,
    input logic [`ATW_LINE_W-1:0] m_fill_lx,
    input logic [`ATW_LINE_W-1:0] m_fill_ly,

    input logic                 s_beat_valid,
    input logic [FILL_ID_W-1:0] s_beat_id,
    input logic                 s_beat_last,

    input logic                      m_texel_valid,
    input logic                      m_texel_ready,
    input logic                      m_texel_eye,
    input logic [   `ATW_BAND_W-1:0] m_texel_band,
    input logic [   `ATW_TILE_W-1:0] m_texel_tile_x,
    input logic [               4:0] m_texel_px,
    input logic [               4:0] m_texel_py,
    input logic                      m_texel_last_of_tile,
    input logic                      m_texel_last_of_band,
    input logic [               1:0] m_texel_lane_valid,
    input logic [               3:0] m_texel_kind,
    input logic [               1:0] m_texel_poison,
    input logic [8*`ATW_TEXEL_W-1:0] m_texel_data,
    input logic [ 2*`ATW_FRAC_W-1:0] m_texel_fx,
    input logic [ 2*`ATW_FRAC_W-1:0] m_texel_fy,

    // internal
    input logic                       entry_valid,
    input logic                       entry_ready,
    input logic                       entry_eye,
    input logic [    `ATW_BAND_W-1:0] entry_band,
    input logic [    `ATW_TILE_W-1:0] entry_tile_x,
    input logic [                4:0] entry_px,
    input logic [                4:0] entry_py,
    input logic [                1:0] entry_lane_valid,
    input logic [                3:0] entry_miss,
    input logic [    4*FILL_ID_W-1:0] entry_fill_id,
    input logic                       commit_valid,
    input logic [      FILL_ID_W-1:0] commit_id,
    input logic                       free_valid,
    input logic [      FILL_ID_W-1:0] free_id,
    input logic [  QUEUE_LEVEL_W-1:0] queue_level,
    input logic                       head_fill,
    input logic                       head_fill_ready,
    input logic                       out_fill,
    input logic                       out_fill_ready,
    input logic [REQUEST_COUNT_W-1:0] request_count
);

  localparam int FILL_SLOTS = 1 << FILL_ID_W;
  localparam int ORDER_DEPTH = 512;
  localparam int ORDER_W = 1 + `ATW_BAND_W + `ATW_TILE_W + 5 + 5 + 2;

  wire                   fill_fire = m_fill_valid && m_fill_ready;
  wire                   texel_fire = m_texel_valid && m_texel_ready;
  wire                   entry_fire = entry_valid && entry_ready;

  // FILL ENTRY SHADOW
  logic [FILL_SLOTS-1:0] busy;
  logic [FILL_SLOTS-1:0] requested;
  logic [FILL_SLOTS-1:0] complete;
  logic [FILL_SLOTS-1:0] committed;
  logic [FILL_SLOTS-1:0] allocate;
  logic [FILL_SLOTS-1:0] release_mask;
  logic                  double_allocation;
  logic [           7:0] busy_count;

  always_comb begin
    allocate = '0;
    double_allocation = 1'b0;
    for (int bank = 0; bank < 4; bank++) begin
      if (entry_fire && entry_miss[bank]) begin
        if (busy[entry_fill_id[bank*FILL_ID_W+:FILL_ID_W]]
            || allocate[entry_fill_id[bank*FILL_ID_W+:FILL_ID_W]]) begin
          double_allocation = 1'b1;
        end
        allocate[entry_fill_id[bank*FILL_ID_W+:FILL_ID_W]] = 1'b1;
      end
    end
    release_mask = '0;
    if (free_valid) begin
      release_mask[free_id] = 1'b1;
    end
    busy_count = '0;
    for (int id = 0; id < FILL_SLOTS; id++) begin
      busy_count = busy_count + 8'(busy[id]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy      <= '0;
      requested <= '0;
      complete  <= '0;
      committed <= '0;
    end else begin
      busy <= (busy | allocate) & ~release_mask;
      if (fill_fire) begin
        requested[m_fill_id] <= 1'b1;
      end
      if (s_beat_valid && s_beat_last) begin
        complete[s_beat_id] <= 1'b1;
      end
      if (commit_valid) begin
        committed[commit_id] <= 1'b1;
      end
      if (free_valid) begin
        requested[free_id] <= 1'b0;
        complete[free_id]  <= 1'b0;
        committed[free_id] <= 1'b0;
      end
    end
  end

  // FILL ENTRY LIFE CYCLE
  a_no_double_allocation :
  assert property (@(posedge clk) disable iff (!rst_n) !double_allocation)
  else $error("atw_tcache: fill entry allocated while busy");

  a_busy_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(busy_count) <= MAX_READ_BURSTS)
  else $error("atw_tcache: %0d fill entries busy", busy_count);

  a_fill_id_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_fire |-> int'(m_fill_id) < MAX_READ_BURSTS)
  else $error("atw_tcache: fill index %0d out of range", m_fill_id);

  a_request_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_fire |-> busy[m_fill_id] && !requested[m_fill_id])
  else $error("atw_tcache: fill request %0d for an idle or already requested entry", m_fill_id);

  a_beat_for_open_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_beat_valid |-> busy[s_beat_id] && requested[s_beat_id] && !complete[s_beat_id])
  else $error("atw_tcache: beat for fill entry %0d that is not waiting for data", s_beat_id);

  a_commit_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> busy[commit_id] && complete[commit_id] && !committed[commit_id])
  else $error("atw_tcache: commit of fill entry %0d twice or before its data", commit_id);

  a_free_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> busy[free_id] && committed[free_id])
  else $error("atw_tcache: fill entry %0d freed without its commit", free_id);

  // QUEUES
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(queue_level) <= QUEUE_DEPTH && !(entry_fire && int'(queue_level) == QUEUE_DEPTH))
  else $error("atw_tcache: request queue overflow");

  a_head_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) head_fill |-> head_fill_ready)
  else $error("atw_tcache: queue head buffer written while full");

  a_output_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_fill |-> out_fill_ready)
  else $error("atw_tcache: texel output buffer written while full");

  a_request_ring_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(request_count) <= int'(busy_count))
  else $error("atw_tcache: more fill requests waiting than busy entries");

  // ENTRY ORDER
  // Every entry leaves with the position and lanes it entered the queue with.
  logic [ORDER_W-1:0] order_fifo[ORDER_DEPTH];
  logic [8:0] order_head;
  logic [8:0] order_tail;
  logic [9:0] order_count;
  wire [ORDER_W-1:0] order_in = {
    entry_eye, entry_band, entry_tile_x, entry_px, entry_py, entry_lane_valid
  };
  wire [ORDER_W-1:0] order_out = {
    m_texel_eye, m_texel_band, m_texel_tile_x, m_texel_px, m_texel_py, m_texel_lane_valid
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_head  <= '0;
      order_tail  <= '0;
      order_count <= '0;
    end else begin
      if (entry_fire) begin
        order_fifo[order_tail] <= order_in;
        order_tail <= order_tail + 1'b1;
      end
      if (texel_fire) begin
        order_head <= order_head + 1'b1;
      end
      order_count <= order_count + 10'(entry_fire) - 10'(texel_fire);
    end
  end

  a_entry_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      texel_fire |-> order_count != 0 && order_out == order_fifo[order_head])
  else $error("atw_tcache: texel entry out of queue order");

  a_lane_valid_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_texel_valid |-> m_texel_lane_valid != 2'b00)
  else $error("atw_tcache: texel entry without a lane");

  // HANDSHAKES
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_pair_ready && !m_fill_valid && !m_texel_valid)
  else $error("atw_tcache: handshake active after reset");

  a_pair_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_pair_valid && !s_pair_ready |=> s_pair_valid && $stable(
      {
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
  }
  ))
  else $error("atw_tcache: pair dropped or changed before s_pair_ready");

  a_fill_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fill_valid && !m_fill_ready |=> m_fill_valid && $stable(
      {m_fill_id, m_fill_eye, m_fill_band, m_fill_lx, m_fill_ly}
  ))
  else $error("atw_tcache: fill request dropped or changed before m_fill_ready");

  a_texel_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_texel_valid && !m_texel_ready |=> m_texel_valid && $stable(
      {
    m_texel_eye,
    m_texel_band,
    m_texel_tile_x,
    m_texel_px,
    m_texel_py,
    m_texel_last_of_tile,
    m_texel_last_of_band,
    m_texel_lane_valid,
    m_texel_kind,
    m_texel_poison,
    m_texel_data,
    m_texel_fx,
    m_texel_fy
  }
  ))
  else $error("atw_tcache: texel entry dropped or changed before m_texel_ready");

endmodule

bind atw_tcache atw_tcache_chk #(
    .MAX_READ_BURSTS(MAX_READ_BURSTS),
    .FILL_ID_W      ($clog2(MAX_READ_BURSTS)),
    .QUEUE_DEPTH    (256),
    .QUEUE_LEVEL_W  (9),
    .REQUEST_COUNT_W($clog2(MAX_READ_BURSTS) + 1)
) u_atw_tcache_chk (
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
    .m_texel_fy          (m_texel_fy),
    .entry_valid         (entry_valid),
    .entry_ready         (entry_ready),
    .entry_eye           (entry_eye),
    .entry_band          (entry_band),
    .entry_tile_x        (entry_tile_x),
    .entry_px            (entry_px),
    .entry_py            (entry_py),
    .entry_lane_valid    (entry_lane_valid),
    .entry_miss          (entry_miss),
    .entry_fill_id       (entry_fill_id),
    .commit_valid        (commit_valid),
    .commit_id           (commit_id),
    .free_valid          (free_valid),
    .free_id             (free_id),
    .queue_level         (u_queue.level_reg),
    .head_fill           (u_queue.read_stage2_reg),
    .head_fill_ready     (u_queue.u_head.s_ready),
    .out_fill            (u_data.behind_push),
    .out_fill_ready      (u_data.u_out.s_ready),
    .request_count       (u_tag.request_count_reg)
);
