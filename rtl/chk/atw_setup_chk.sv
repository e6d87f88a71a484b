// Bound checker for atw_setup handshakes, plane-record order and tile flow.
module atw_setup_chk #(
    parameter int AXI_ADDR_WIDTH = 40
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [                11:0] cfg_out_width,
    input logic [                11:0] cfg_out_height,
    input logic [2*AXI_ADDR_WIDTH-1:0] cfg_plane_base,
    input logic                        drain_request,
    input logic                        s_tile_valid,
    input logic                        s_tile_ready,
    input logic                        s_tile_eye,
    input logic [                 5:0] s_tile_band,
    input logic [                 5:0] s_tile_x,
    input logic                        s_tile_last_of_eye,
    input logic                        s_tile_last_of_band,
    input logic [               111:0] s_tile_pose,
    input logic                        m_plane_valid,
    input logic                        m_plane_ready,
    input logic [  AXI_ADDR_WIDTH-1:0] m_plane_addr,
    input logic [                 5:0] m_plane_band,
    input logic                        s_record_valid,
    input logic                        s_record_ready,
    input logic [               127:0] s_record_data,
    input logic                        s_record_error,
    input logic                        m_desc_valid,
    input logic                        m_desc_ready,
    input logic                        m_desc_eye,
    input logic [                 5:0] m_desc_band,
    input logic [                 5:0] m_desc_tile_x,
    input logic [                 1:0] m_desc_sub_x,
    input logic [                 1:0] m_desc_sub_y,
    input logic [                 1:0] m_desc_size,
    input logic                        m_desc_transparent,
    input logic                        m_desc_poison,
    input logic                        m_desc_first_of_eye,
    input logic                        m_desc_last_of_tile,
    input logic                        m_desc_last_of_band,
    input logic [               368:0] m_desc_g,
    input logic                        pair,
    input logic                        command_eye,
    input logic [                 5:0] command_band,
    input logic [                 5:0] command_x,
    input logic                        entry_error,
    input logic                        tile_valid,
    input logic                        tile_ready,
    input logic                        tile_eye,
    input logic [                 5:0] tile_band,
    input logic [                 5:0] tile_x,
    input logic                        flags_valid
);

  localparam int QUEUE = 16;
  localparam int QUEUE_W = $clog2(QUEUE);

  logic tile_take;
  logic plane_take;
  logic record_take;
  logic unit_tile_take;
  logic [6:0] tiles_per_row;
  logic [5:0] bursts_per_row;
  logic [6:0] bands_per_frame;

  assign tile_take = s_tile_valid && s_tile_ready;
  assign plane_take = m_plane_valid && m_plane_ready;
  assign record_take = s_record_valid && s_record_ready;
  assign unit_tile_take = tile_valid && tile_ready;
  assign tiles_per_row = 7'((cfg_out_width + 12'd31) >> 5);
  assign bursts_per_row = 6'((cfg_out_width + 12'd127) >> 7);
  assign bands_per_frame = 7'((cfg_out_height + 12'd31) >> 5);

  // RESET
  a_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !s_tile_ready && !s_record_ready && !m_plane_valid &&
      !m_desc_valid)
  else $error("atw_setup: handshake active after reset");

  // HANDSHAKES
  a_tile_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_tile_valid && !s_tile_ready |=> s_tile_valid &&
      $stable(
      {s_tile_eye, s_tile_band, s_tile_x, s_tile_last_of_eye, s_tile_last_of_band, s_tile_pose}
  ))
  else $error("atw_setup: tile command dropped or changed before s_tile_ready");

  a_plane_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_plane_valid && !m_plane_ready |=> m_plane_valid &&
      $stable(
      {m_plane_addr, m_plane_band}
  ))
  else $error("atw_setup: plane request dropped or changed before m_plane_ready");

  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_record_valid && !s_record_ready |=>
      s_record_valid && $stable(
      {s_record_data, s_record_error}
  ))
  else $error("atw_setup: record dropped or changed before s_record_ready");

  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_desc_valid && !m_desc_ready |=> m_desc_valid &&
      $stable(
      {
        m_desc_eye,
        m_desc_band,
        m_desc_tile_x,
        m_desc_sub_x,
        m_desc_sub_y,
        m_desc_size,
        m_desc_transparent,
        m_desc_poison,
        m_desc_first_of_eye,
        m_desc_last_of_tile,
        m_desc_last_of_band,
        m_desc_g
      }
  ))
  else $error("atw_setup: descriptor dropped or changed before m_desc_ready");

  // TILE COMMANDS
  a_last_of_eye :
  assert property (@(posedge clk) disable iff (!rst_n) tile_take |->
      s_tile_last_of_eye == (7'(s_tile_x) + 7'd1 == tiles_per_row))
  else $error("atw_setup: last_of_eye on tile %0d of a %0d-tile row", s_tile_x, tiles_per_row);

  // DRAIN
  a_no_request_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) drain_request && !(m_plane_valid && !m_plane_ready)
      |=> !m_plane_valid)
  else $error("atw_setup: plane request issued during drain");

  // PLANE REQUESTS
  // Every request belongs to the oldest started band whose bursts are not all
  // out, left eye first, in burst order.
  logic [5:0] started_band[QUEUE];
  logic [QUEUE_W:0] started_head;
  logic [QUEUE_W:0] started_tail;
  logic request_eye;
  logic [5:0] request_burst;
  logic [AXI_ADDR_WIDTH-1:0] request_base;
  logic [AXI_ADDR_WIDTH-1:0] expected_addr;
  logic started_any;

  assign started_any = started_head != started_tail;
  assign request_base = request_eye ? cfg_plane_base[AXI_ADDR_WIDTH+:AXI_ADDR_WIDTH] :
      cfg_plane_base[0+:AXI_ADDR_WIDTH];
  assign expected_addr = request_base + AXI_ADDR_WIDTH'(
      64'd64 * (64'(started_band[started_head[QUEUE_W-1:0]]) * 64'(bursts_per_row) + 64'(request_burst)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_head  <= '0;
      started_tail  <= '0;
      request_eye   <= 1'b0;
      request_burst <= '0;
    end else begin
      if (tile_take && !s_tile_eye && s_tile_x == 6'd0) begin
        started_band[started_tail[QUEUE_W-1:0]] <= s_tile_band;
        started_tail <= started_tail + 1'b1;
      end
      if (plane_take) begin
        if (request_burst + 6'd1 == bursts_per_row) begin
          request_burst <= '0;
          request_eye   <= !request_eye;
          if (request_eye) started_head <= started_head + 1'b1;
        end else begin
          request_burst <= request_burst + 6'd1;
        end
      end
    end
  end

  a_request_after_band_start :
  assert property (@(posedge clk) disable iff (!rst_n) m_plane_valid |-> started_any)
  else $error("atw_setup: plane request before its band's first tile command");

  a_request_band :
  assert property (@(posedge clk) disable iff (!rst_n) m_plane_valid |->
      m_plane_band == started_band[started_head[QUEUE_W-1:0]])
  else $error("atw_setup: plane request for band %0d out of order", m_plane_band);

  a_request_addr :
  assert property (@(posedge clk) disable iff (!rst_n) m_plane_valid |-> m_plane_addr == expected_addr)
  else $error("atw_setup: plane request at %h, expected %h", m_plane_addr, expected_addr);

  a_request_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_plane_valid |-> m_plane_addr[5:0] == 6'd0)
  else $error("atw_setup: plane request %h not 64-byte aligned", m_plane_addr);

  a_request_in_array :
  assert property (@(posedge clk) disable iff (!rst_n) m_plane_valid |->
      m_plane_addr >= request_base &&
      65'(m_plane_addr) < 65'(request_base) + 65'd64 * 65'(bursts_per_row) * 65'(bands_per_frame))
  else $error("atw_setup: plane request %h outside the plane-record array", m_plane_addr);

  // RECORD ORDER
  // Records come back in request order; each non-padding record must meet the
  // tile command of its own eye, band and column.
  logic [12:0] record_id[QUEUE];  // {eye, band, column}
  logic [QUEUE_W:0] record_head;
  logic [QUEUE_W:0] record_tail;
  logic [13:0] paired_id[QUEUE];  // {error, eye, band, column}
  logic [QUEUE_W:0] paired_head;
  logic [QUEUE_W:0] paired_tail;
  logic [12:0] record_head_id;
  logic [13:0] paired_head_id;

  assign record_head_id = record_id[record_head[QUEUE_W-1:0]];
  assign paired_head_id = paired_id[paired_head[QUEUE_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_head <= '0;
      record_tail <= '0;
      paired_head <= '0;
      paired_tail <= '0;
    end else begin
      if (plane_take) begin
        for (int i = 0; i < 4; i++) begin
          record_id[record_tail[QUEUE_W-1:0]+QUEUE_W'(i)] <= {
            request_eye, m_plane_band, 6'(4 * request_burst + 6'(i))
          };
        end
        record_tail <= record_tail + 5'd4;
      end
      if (record_take) begin
        record_head <= record_head + 1'b1;
        if (7'(record_head_id[5:0]) < tiles_per_row) begin
          paired_id[paired_tail[QUEUE_W-1:0]] <= {s_record_error, record_head_id};
          paired_tail <= paired_tail + 1'b1;
        end
      end
      if (pair) begin
        paired_head <= paired_head + 1'b1;
      end
    end
  end

  a_record_expected :
  assert property (@(posedge clk) disable iff (!rst_n) record_take |-> record_head != record_tail)
  else $error("atw_setup: record arrived with no burst outstanding");

  a_records_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) (record_tail - record_head) <= 5'd8)
  else $error("atw_setup: more than eight records requested ahead");

  a_record_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pair |-> paired_head != paired_tail &&
      paired_head_id == {entry_error, command_eye, command_band, command_x})
  else
    $error(
        "atw_setup: tile %0d of band %0d, eye %0d met the wrong record",
        command_x,
        command_band,
        command_eye
    );

  // ONE MATRIX PER JOB
  logic [12:0] job_id[QUEUE];
  logic [QUEUE_W:0] job_head;
  logic [QUEUE_W:0] job_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_head <= '0;
      job_tail <= '0;
    end else begin
      if (pair) begin
        job_id[job_tail[QUEUE_W-1:0]] <= {command_eye, command_band, command_x};
        job_tail <= job_tail + 1'b1;
      end
      if (unit_tile_take) begin
        job_head <= job_head + 1'b1;
      end
    end
  end

  a_matrix_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) unit_tile_take |-> job_head != job_tail &&
      job_id[job_head[QUEUE_W-1:0]] == {tile_eye, tile_band, tile_x})
  else
    $error(
        "atw_setup: matrix for tile %0d of band %0d out of order or without a job",
        tile_x,
        tile_band
    );

  a_flags_with_matrix :
  assert property (@(posedge clk) disable iff (!rst_n) tile_valid |-> flags_valid)
  else $error("atw_setup: tile matrix without its flags");

endmodule

bind atw_setup atw_setup_chk #(
    .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH)
) u_atw_setup_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_out_width      (cfg_out_width),
    .cfg_out_height     (cfg_out_height),
    .cfg_plane_base     (cfg_plane_base),
    .drain_request      (drain_request),
    .s_tile_valid       (s_tile_valid),
    .s_tile_ready       (s_tile_ready),
    .s_tile_eye         (s_tile_eye),
    .s_tile_band        (s_tile_band),
    .s_tile_x           (s_tile_x),
    .s_tile_last_of_eye (s_tile_last_of_eye),
    .s_tile_last_of_band(s_tile_last_of_band),
    .s_tile_pose        (s_tile_pose),
    .m_plane_valid      (m_plane_valid),
    .m_plane_ready      (m_plane_ready),
    .m_plane_addr       (m_plane_addr),
    .m_plane_band       (m_plane_band),
    .s_record_valid     (s_record_valid),
    .s_record_ready     (s_record_ready),
    .s_record_data      (s_record_data),
    .s_record_error     (s_record_error),
    .m_desc_valid       (m_desc_valid),
    .m_desc_ready       (m_desc_ready),
    .m_desc_eye         (m_desc_eye),
    .m_desc_band        (m_desc_band),
    .m_desc_tile_x      (m_desc_tile_x),
    .m_desc_sub_x       (m_desc_sub_x),
    .m_desc_sub_y       (m_desc_sub_y),
    .m_desc_size        (m_desc_size),
    .m_desc_transparent (m_desc_transparent),
    .m_desc_poison      (m_desc_poison),
    .m_desc_first_of_eye(m_desc_first_of_eye),
    .m_desc_last_of_tile(m_desc_last_of_tile),
    .m_desc_last_of_band(m_desc_last_of_band),
    .m_desc_g           (m_desc_g),
    .pair               (pair),
    .command_eye        (command_eye),
    .command_band       (command_band),
    .command_x          (command_x),
    .entry_error        (entry_error),
    .tile_valid         (tile_valid),
    .tile_ready         (tile_ready),
    .tile_eye           (tile_eye),
    .tile_band          (tile_band),
    .tile_x             (tile_x),
    .flags_valid        (flags_valid)
);
