// Bound checker for atw_wr handshakes, buffer ownership, queues and retirement.
module atw_wr_chk #(
    parameter int AXI_DATA_WIDTH = 128,
    parameter int AXI_ADDR_WIDTH = 40
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      drain_request,
    input logic                      s_pixel_valid,
    input logic                      s_pixel_ready,
    input logic                      s_pixel_eye,
    input logic [               5:0] s_pixel_band,
    input logic [               5:0] s_pixel_tile_x,
    input logic [               4:0] s_pixel_px,
    input logic [               4:0] s_pixel_py,
    input logic                      s_pixel_last_of_tile,
    input logic                      s_pixel_last_of_band,
    input logic [               1:0] s_pixel_lane_valid,
    input logic [              63:0] s_pixel_data,
    input logic [               1:0] s_pixel_poison,
    input logic [AXI_ADDR_WIDTH-1:0] m_axi_awaddr,
    input logic [               7:0] m_axi_awlen,
    input logic                      m_axi_awvalid,
    input logic                      m_axi_awready,
    input logic [AXI_DATA_WIDTH-1:0] m_axi_wdata,
    input logic                      m_axi_wlast,
    input logic                      m_axi_wvalid,
    input logic                      m_axi_wready,
    input logic                      m_axi_bvalid,
    input logic                      m_axi_bready,
    input logic                      m_retire_valid,
    input logic [               5:0] m_retire_band,
    input logic                      writes_idle,
    input logic                      buffer_write,
    input logic                      buffer_write_select,
    input logic                      buffer_read,
    input logic                      buffer_read_select,
    input logic                      tile_valid,
    input logic                      tile_buffer,
    input logic                      release_valid,
    input logic                      release_buffer,
    input logic [               1:0] busy,
    input logic                      tile_queue_ready,
    input logic                      aw_queue_push,
    input logic                      aw_queue_ready,
    input logic                      command_push,
    input logic                      command_ready,
    input logic                      data_queue_push,
    input logic                      data_queue_ready,
    input logic [               3:0] reads_in_flight,
    input logic                      b_queue_ready,
    input logic                      b_queue_valid,
    input logic [               4:0] generated,
    input logic [               4:0] accepted
);

  localparam int DATA_DEPTH = 6;
  localparam int MAX_WRITE_BURSTS = 16;
  localparam int BAND_QUEUE = 8;
  localparam int BAND_POINTER_W = $clog2(BAND_QUEUE);

  logic pixel_fire;
  logic aw_fire;
  logic w_fire;

  assign pixel_fire = s_pixel_valid && s_pixel_ready;
  assign aw_fire    = m_axi_awvalid && m_axi_awready;
  assign w_fire     = m_axi_wvalid && m_axi_wready;

  // RESET
  a_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready
      && !m_retire_valid && !s_pixel_ready)
  else $error("atw_wr: output active after reset");

  // HANDSHAKES
  a_pixel_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_pixel_valid && !s_pixel_ready |=> s_pixel_valid
      && $stable(
      s_pixel_eye
  ) && $stable(
      s_pixel_band
  ) && $stable(
      s_pixel_tile_x
  ) && $stable(
      s_pixel_px
  ) && $stable(
      s_pixel_py
  ) && $stable(
      s_pixel_last_of_tile
  ) && $stable(
      s_pixel_last_of_band
  ) && $stable(
      s_pixel_lane_valid
  ) && $stable(
      s_pixel_data
  ) && $stable(
      s_pixel_poison
  ))
  else $error("atw_wr: pixel transfer dropped or changed before ready");

  a_pixel_pair :
  assert property (@(posedge clk) disable iff (!rst_n) s_pixel_valid |-> !s_pixel_px[0]
      && (s_pixel_lane_valid != 2'b00))
  else $error("atw_wr: pixel transfer at odd px or with no lane");

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid
      && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("atw_wr: AW dropped or changed before AWREADY");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid
      && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ))
  else $error("atw_wr: W dropped or changed before WREADY");

  a_bready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_axi_bready)
  else $error("atw_wr: BREADY low");

  // BUFFER OWNERSHIP
  a_buffer_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(buffer_write && buffer_read
      && (buffer_write_select == buffer_read_select)))
  else $error("atw_wr: tile buffer %0d written and read in one cycle", buffer_read_select);

  a_read_owned_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_read |-> busy[buffer_read_select])
  else $error("atw_wr: read of tile buffer %0d before it is complete", buffer_read_select);

  a_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> busy[release_buffer])
  else $error("atw_wr: release of free tile buffer %0d", release_buffer);

  a_release_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> $past(
      w_fire && m_axi_wlast
  ))
  else $error("atw_wr: tile buffer released before its last beat");

  a_tile_owned :
  assert property (@(posedge clk) disable iff (!rst_n) tile_valid |-> busy[tile_buffer])
  else $error("atw_wr: tile handed over without owning buffer %0d", tile_buffer);

  // QUEUES
  a_tile_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) tile_valid |-> tile_queue_ready)
  else $error("atw_wr: tile queue full");

  a_aw_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) aw_queue_push |-> aw_queue_ready)
  else $error("atw_wr: AW queue full");

  a_command_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) command_push |-> command_ready)
  else $error("atw_wr: W command queue full");

  a_data_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) data_queue_push |-> data_queue_ready)
  else $error("atw_wr: W data queue full");

  a_data_credit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(reads_in_flight) <= DATA_DEPTH)
  else $error("atw_wr: %0d buffer reads in flight", reads_in_flight);

  a_response_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> b_queue_ready)
  else $error("atw_wr: response queue full");

  a_response_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> b_queue_valid)
  else $error("atw_wr: write response with no burst outstanding");

  // OUTSTANDING BURSTS
  a_generated_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(generated) <= MAX_WRITE_BURSTS)
  else $error("atw_wr: %0d bursts outstanding", generated);

  a_accepted_within_generated :
  assert property (@(posedge clk) disable iff (!rst_n) accepted <= generated)
  else $error("atw_wr: more bursts accepted than generated");

  a_idle_exact :
  assert property (@(posedge clk) disable iff (!rst_n) writes_idle |-> !m_axi_awvalid && (accepted == 0))
  else $error("atw_wr: writes_idle with a burst owed");

  a_drain_no_new_aw :
  assert property (@(posedge clk) disable iff (!rst_n) drain_request && !m_axi_awvalid |=> !m_axi_awvalid)
  else $error("atw_wr: new AW during drain");

  // RETIREMENT ORDER
  // Bands retire in the order their last pixels arrived.
  logic [5:0] band_order[BAND_QUEUE];
  logic [BAND_POINTER_W-1:0] band_head;
  logic [BAND_POINTER_W-1:0] band_tail;
  logic [BAND_POINTER_W:0] band_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      band_head  <= '0;
      band_tail  <= '0;
      band_count <= '0;
    end else begin
      if (pixel_fire && s_pixel_last_of_band) begin
        band_order[band_tail] <= s_pixel_band;
        band_tail <= band_tail + 1'b1;
      end
      if (m_retire_valid) begin
        band_head <= band_head + 1'b1;
      end
      band_count <= band_count + (BAND_POINTER_W + 1)'(pixel_fire && s_pixel_last_of_band)
          - (BAND_POINTER_W + 1)'(m_retire_valid);
    end
  end

  a_retire_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_retire_valid |-> (band_count != 0)
      && (m_retire_band == band_order[band_head]))
  else $error("atw_wr: band %0d retired out of order", m_retire_band);

endmodule

bind atw_wr atw_wr_chk #(
    .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
    .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH)
) u_atw_wr_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .drain_request       (drain_request),
    .s_pixel_valid       (s_pixel_valid),
    .s_pixel_ready       (s_pixel_ready),
    .s_pixel_eye         (s_pixel_eye),
    .s_pixel_band        (s_pixel_band),
    .s_pixel_tile_x      (s_pixel_tile_x),
    .s_pixel_px          (s_pixel_px),
    .s_pixel_py          (s_pixel_py),
    .s_pixel_last_of_tile(s_pixel_last_of_tile),
    .s_pixel_last_of_band(s_pixel_last_of_band),
    .s_pixel_lane_valid  (s_pixel_lane_valid),
    .s_pixel_data        (s_pixel_data),
    .s_pixel_poison      (s_pixel_poison),
    .m_axi_awaddr        (m_axi_awaddr),
    .m_axi_awlen         (m_axi_awlen),
    .m_axi_awvalid       (m_axi_awvalid),
    .m_axi_awready       (m_axi_awready),
    .m_axi_wdata         (m_axi_wdata),
    .m_axi_wlast         (m_axi_wlast),
    .m_axi_wvalid        (m_axi_wvalid),
    .m_axi_wready        (m_axi_wready),
    .m_axi_bvalid        (m_axi_bvalid),
    .m_axi_bready        (m_axi_bready),
    .m_retire_valid      (m_retire_valid),
    .m_retire_band       (m_retire_band),
    .writes_idle         (writes_idle),
    .buffer_write        (buffer_write),
    .buffer_write_select (buffer_write_select),
    .buffer_read         (buffer_read),
    .buffer_read_select  (buffer_read_select),
    .tile_valid          (tile_valid),
    .tile_buffer         (tile_buffer),
    .release_valid       (release_valid),
    .release_buffer      (release_buffer),
    .busy                (u_assemble.busy_reg),
    .tile_queue_ready    (u_axi.tile_queue_ready),
    .aw_queue_push       (u_axi.address2_valid_reg),
    .aw_queue_ready      (u_axi.aw_queue_ready),
    .command_push        (u_axi.emit),
    .command_ready       (u_axi.command_ready),
    .data_queue_push     (u_axi.pipe2_valid_reg),
    .data_queue_ready    (u_axi.data_queue_ready),
    .reads_in_flight     (u_axi.reads_in_flight),
    .b_queue_ready       (u_axi.u_retire.b_queue_ready),
    .b_queue_valid       (u_axi.u_retire.b_queue_valid),
    .generated           (u_axi.u_retire.generated_reg),
    .accepted            (u_axi.u_retire.accepted_reg)
);
