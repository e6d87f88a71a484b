// Bound checker for atw_fetch handshakes, read bookkeeping and the drain.
module atw_fetch_chk #(
    parameter int AXI_DATA_WIDTH  = 128,
    parameter int AXI_ADDR_WIDTH  = 40,
    parameter int MAX_READ_BURSTS = 32
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 drain_request,
    input logic                                 s_plane_valid,
    input logic                                 s_plane_ready,
    input logic [           AXI_ADDR_WIDTH-1:0] s_plane_addr,
    input logic [                          5:0] s_plane_band,
    input logic                                 m_record_valid,
    input logic                                 m_record_ready,
    input logic [                        127:0] m_record_data,
    input logic                                 m_record_error,
    input logic                                 s_fill_valid,
    input logic                                 s_fill_ready,
    input logic [  $clog2(MAX_READ_BURSTS)-1:0] s_fill_id,
    input logic                                 s_fill_eye,
    input logic [                          5:0] s_fill_band,
    input logic [                          9:0] s_fill_lx,
    input logic [                          9:0] s_fill_ly,
    input logic                                 m_beat_valid,
    input logic [  $clog2(MAX_READ_BURSTS)-1:0] m_beat_id,
    input logic [                          2:0] m_beat_index,
    input logic                                 m_beat_last,
    input logic [    $clog2(MAX_READ_BURSTS):0] m_axi_arid,
    input logic [           AXI_ADDR_WIDTH-1:0] m_axi_araddr,
    input logic                                 m_axi_arvalid,
    input logic                                 m_axi_arready,
    input logic [    $clog2(MAX_READ_BURSTS):0] m_axi_rid,
    input logic                                 m_axi_rlast,
    input logic                                 m_axi_rvalid,
    input logic                                 m_axi_rready,
    input logic                                 reads_idle,
    input logic                                 ev_read_error,
    input logic [$clog2(MAX_READ_BURSTS+1)-1:0] outstanding_reg,
    input logic [                          2:0] r_beat_index,
    input logic                                 issue_plane,
    input logic                                 plane_table_ready,
    input logic                                 plane_done,
    input logic                                 plane_head_valid,
    input logic [                          1:0] plane_level
);

  localparam int ID_W = $clog2(MAX_READ_BURSTS) + 1;
  localparam int IDS = 1 << ID_W;
  localparam int BEATS = 512 / AXI_DATA_WIDTH;
  localparam logic [ID_W-1:0] PLANE_ID = ID_W'(MAX_READ_BURSTS);
  localparam int PLANE_DEPTH = 2;

  logic ar_fire;
  logic r_fire;
  logic r_done;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;
  assign r_done  = r_fire && m_axi_rlast;

  // PER-ID OUTSTANDING BURSTS
  logic [7:0] id_outstanding[IDS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) id_outstanding[id] <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        id_outstanding[id] <= id_outstanding[id]
            + 8'(ar_fire && (m_axi_arid == ID_W'(id)))
            - 8'(r_done && (m_axi_rid == ID_W'(id)));
      end
    end
  end

  // RESET
  a_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axi_arvalid && !m_record_valid && !m_beat_valid
      && !s_plane_ready && !s_fill_ready && !ev_read_error)
  else $error("atw_fetch: output active after reset");

  // HANDSHAKES
  a_plane_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_plane_valid && !s_plane_ready |=> s_plane_valid
      && $stable(
      s_plane_addr
  ) && $stable(
      s_plane_band
  ))
  else $error("atw_fetch: plane request dropped or changed before ready");

  a_fill_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_fill_valid && !s_fill_ready |=> s_fill_valid
      && $stable(
      s_fill_id
  ) && $stable(
      s_fill_eye
  ) && $stable(
      s_fill_band
  ) && $stable(
      s_fill_lx
  ) && $stable(
      s_fill_ly
  ))
  else $error("atw_fetch: fill request dropped or changed before ready");

  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_record_valid && !m_record_ready |=> m_record_valid
      && $stable(
      m_record_data
  ) && $stable(
      m_record_error
  ))
  else $error("atw_fetch: record dropped or changed before ready");

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid
      && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ))
  else $error("atw_fetch: AR dropped or changed before ARREADY");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid
      && $stable(
      m_axi_rid
  ) && $stable(
      m_axi_rlast
  ))
  else $error("atw_fetch: R beat dropped or changed before RREADY");

  // READ BOOKKEEPING
  a_outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(outstanding_reg) <= MAX_READ_BURSTS)
  else $error("atw_fetch: %0d reads outstanding", outstanding_reg);

  a_fill_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire && (m_axi_arid != PLANE_ID)
      |-> (int'(m_axi_arid) < MAX_READ_BURSTS) && (id_outstanding[m_axi_arid] == 0))
  else $error("atw_fetch: AR on fill id %0d already in flight", m_axi_arid);

  a_r_id_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> id_outstanding[m_axi_rid] != 0)
  else $error("atw_fetch: R beat for id %0d with nothing outstanding", m_axi_rid);

  a_rlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> m_axi_rlast == (int'(r_beat_index) == BEATS - 1))
  else $error("atw_fetch: RLAST on beat %0d of id %0d", r_beat_index, m_axi_rid);

  a_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_beat_valid
      |-> m_beat_last == (int'(m_beat_index) == BEATS - 1))
  else $error("atw_fetch: fill %0d beat %0d last flag wrong", m_beat_id, m_beat_index);

  // PLANE TABLE
  a_plane_table_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) issue_plane
      |-> plane_table_ready && (int'(plane_level) < PLANE_DEPTH))
  else $error("atw_fetch: plane request issued with the plane table full");

  a_plane_table_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) plane_done |-> plane_head_valid)
  else $error("atw_fetch: plane burst completed with no plane request outstanding");

  // RREADY drops only while the gather buffer holds records.
  a_rready_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> m_axi_rready == !m_record_valid)
  else $error("atw_fetch: RREADY low without records pending");

  // IDLE AND DRAIN
  a_idle_exact :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> reads_idle == (outstanding_reg == 0))
  else $error("atw_fetch: reads_idle disagrees with the outstanding count");

  a_idle_no_ar :
  assert property (@(posedge clk) disable iff (!rst_n) reads_idle |-> !m_axi_arvalid)
  else $error("atw_fetch: reads_idle with an AR presented");

  a_drain_no_new_ar :
  assert property (@(posedge clk) disable iff (!rst_n) drain_request && !m_axi_arvalid |=> !m_axi_arvalid)
  else $error("atw_fetch: new AR during drain");

  a_error_event_at_last :
  assert property (@(posedge clk) disable iff (!rst_n) ev_read_error |-> $past(r_done))
  else $error("atw_fetch: read error event without a completed burst");

endmodule

bind atw_fetch atw_fetch_chk #(
    .AXI_DATA_WIDTH (AXI_DATA_WIDTH),
    .AXI_ADDR_WIDTH (AXI_ADDR_WIDTH),
    .MAX_READ_BURSTS(MAX_READ_BURSTS)
) u_atw_fetch_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .drain_request    (drain_request),
    .s_plane_valid    (s_plane_valid),
    .s_plane_ready    (s_plane_ready),
    .s_plane_addr     (s_plane_addr),
    .s_plane_band     (s_plane_band),
    .m_record_valid   (m_record_valid),
    .m_record_ready   (m_record_ready),
    .m_record_data    (m_record_data),
    .m_record_error   (m_record_error),
    .s_fill_valid     (s_fill_valid),
    .s_fill_ready     (s_fill_ready),
    .s_fill_id        (s_fill_id),
    .s_fill_eye       (s_fill_eye),
    .s_fill_band      (s_fill_band),
    .s_fill_lx        (s_fill_lx),
    .s_fill_ly        (s_fill_ly),
    .m_beat_valid     (m_beat_valid),
    .m_beat_id        (m_beat_id),
    .m_beat_index     (m_beat_index),
    .m_beat_last      (m_beat_last),
    .m_axi_arid       (m_axi_arid),
    .m_axi_araddr     (m_axi_araddr),
    .m_axi_arvalid    (m_axi_arvalid),
    .m_axi_arready    (m_axi_arready),
    .m_axi_rid        (m_axi_rid),
    .m_axi_rlast      (m_axi_rlast),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rready     (m_axi_rready),
    .reads_idle       (reads_idle),
    .ev_read_error    (ev_read_error),
    .outstanding_reg  (outstanding_reg),
    .r_beat_index     (r_beat_index),
    .issue_plane      (issue_plane),
    .plane_table_ready(plane_table_ready),
    .plane_done       (plane_done),
    .plane_head_valid (plane_head_valid),
    .plane_level      (plane_level)
);
