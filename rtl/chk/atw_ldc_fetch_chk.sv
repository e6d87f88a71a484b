// Bound checker for atw_ldc_fetch AXI reads, fill answers and request handshakes.
`include "atw_ldc_defines.vh"

module atw_ldc_fetch_chk #(
    parameter int AXI_DATA_WIDTH  = 128,
    parameter int AXI_ADDR_WIDTH  = 40,
    parameter int MAX_READ_BURSTS = 32
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [         AXI_ADDR_WIDTH-1:0] cfg_src_base,
    input logic [       `ATW_LDC_PITCH_W-1:0] cfg_src_pitch,
    input logic [         AXI_ADDR_WIDTH-1:0] cfg_mesh_base,
    input logic [       `ATW_LDC_PITCH_W-1:0] cfg_mesh_pitch,
    input logic                               flush,
    input logic                               mesh_req_valid,
    input logic                               mesh_req_ready,
    input logic [    `ATW_LDC_MESH_ROW_W-1:0] mesh_req_row,
    input logic [  `ATW_LDC_MESH_BURST_W-1:0] mesh_req_burst,
    input logic                               mesh_data_valid,
    input logic [         AXI_DATA_WIDTH-1:0] mesh_data,
    input logic                               mesh_data_error,
    input logic                               mesh_data_last,
    input logic                               fill_req_valid,
    input logic                               fill_req_ready,
    input logic [$clog2(MAX_READ_BURSTS)-1:0] fill_req_id,
    input logic [    `ATW_LDC_LINE_ROW_W-1:0] fill_req_row,
    input logic [ `ATW_LDC_LINE_COLUMN_W-1:0] fill_req_column,
    input logic                               fill_beat_valid,
    input logic [$clog2(MAX_READ_BURSTS)-1:0] fill_beat_id,
    input logic [        `ATW_LDC_BEAT_W-1:0] fill_beat_index,
    input logic [         AXI_DATA_WIDTH-1:0] fill_beat_data,
    input logic                               fill_done_valid,
    input logic [$clog2(MAX_READ_BURSTS)-1:0] fill_done_id,
    input logic                               fill_done_error,
    input logic [  $clog2(MAX_READ_BURSTS):0] m_axi_arid,
    input logic [         AXI_ADDR_WIDTH-1:0] m_axi_araddr,
    input logic [                        7:0] m_axi_arlen,
    input logic [                        2:0] m_axi_arsize,
    input logic [                        1:0] m_axi_arburst,
    input logic [                        3:0] m_axi_arcache,
    input logic [                        2:0] m_axi_arprot,
    input logic                               m_axi_arvalid,
    input logic                               m_axi_arready,
    input logic [  $clog2(MAX_READ_BURSTS):0] m_axi_rid,
    input logic [         AXI_DATA_WIDTH-1:0] m_axi_rdata,
    input logic [                        1:0] m_axi_rresp,
    input logic                               m_axi_rlast,
    input logic                               m_axi_rvalid,
    input logic                               m_axi_rready,
    input logic                               ev_read_error,
    input logic                               ev_read_error_mesh,
    input logic [         AXI_ADDR_WIDTH-1:0] ev_read_error_address,
    input logic                               ev_fill_issued,
    input logic                               ev_mesh_issued,
    input logic                               fetch_idle,
    input logic                               cancel,
    input logic                               cancel_ready
);

  localparam int ADDR_W = AXI_ADDR_WIDTH;
  localparam int FILL_ID_W = $clog2(MAX_READ_BURSTS);
  localparam int ID_W = FILL_ID_W + 1;
  localparam int IDS = 1 << ID_W;
  localparam int BEATS = 512 / AXI_DATA_WIDTH;
  localparam int MESH_DEPTH = 64;  // ring for accepted mesh requests and issued mesh bursts
  localparam int ADDRESS_PIPELINE = 5;  // selection, two address stages, low add, AR
  localparam logic [ID_W-1:0] MESH_ID = ID_W'(MAX_READ_BURSTS);

  logic ar_fire;
  logic ar_mesh;
  logic r_fire;
  logic r_done;
  logic r_mesh;
  logic r_error;
  logic mesh_take;
  logic fill_take;
  logic [2:0] r_beat_expected;
  logic r_burst_error;
  logic [ADDR_W-1:0] r_burst_address;

  assign ar_fire   = m_axi_arvalid && m_axi_arready;
  assign ar_mesh   = (m_axi_arid == MESH_ID);
  assign r_fire    = m_axi_rvalid && m_axi_rready;
  assign r_done    = r_fire && m_axi_rlast;
  assign r_mesh    = (m_axi_rid == MESH_ID);
  assign r_error   = m_axi_rresp[1];
  assign mesh_take = mesh_req_valid && mesh_req_ready;
  assign fill_take = fill_req_valid && fill_req_ready;

  // BURSTS IN FLIGHT
  logic [7:0] id_outstanding[IDS];
  logic [2:0] beat_count[IDS];
  logic error_seen[IDS];
  logic [ADDR_W-1:0] fill_address[IDS];
  int in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        id_outstanding[id] <= '0;
        beat_count[id] <= '0;
        error_seen[id] <= 1'b0;
      end
      in_flight <= 0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        id_outstanding[id] <= id_outstanding[id]
            + 8'(ar_fire && (m_axi_arid == ID_W'(id)))
            - 8'(r_done && (m_axi_rid == ID_W'(id)));
      end
      if (r_fire) begin
        beat_count[m_axi_rid] <= m_axi_rlast ? 3'd0 : beat_count[m_axi_rid] + 3'd1;
        error_seen[m_axi_rid] <= !m_axi_rlast && (error_seen[m_axi_rid] || r_error);
      end
      if (ar_fire && !ar_mesh) begin
        fill_address[m_axi_arid] <= m_axi_araddr;
      end
      in_flight <= in_flight + int'(ar_fire) - int'(r_done);
    end
  end

  assign r_beat_expected = beat_count[m_axi_rid];
  assign r_burst_error   = error_seen[m_axi_rid] || r_error;

  // MESH REQUESTS AND BURSTS IN ORDER
  logic [`ATW_LDC_MESH_ROW_W-1:0] mesh_row[MESH_DEPTH];
  logic [`ATW_LDC_MESH_BURST_W-1:0] mesh_burst[MESH_DEPTH];
  logic [ADDR_W-1:0] mesh_address[MESH_DEPTH];
  int mesh_request_tail;
  int mesh_request_head;
  int mesh_address_tail;
  int mesh_address_head;
  logic [ADDR_W-1:0] mesh_expected_address;

  assign r_burst_address = r_mesh ? mesh_address[mesh_address_head%MESH_DEPTH] : fill_address[m_axi_rid];

  assign mesh_expected_address = cfg_mesh_base
      + ADDR_W'(mesh_row[mesh_request_head%MESH_DEPTH]) * ADDR_W'(cfg_mesh_pitch)
      + ADDR_W'({mesh_burst[mesh_request_head%MESH_DEPTH], 6'd0});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mesh_request_tail <= 0;
      mesh_request_head <= 0;
      mesh_address_tail <= 0;
      mesh_address_head <= 0;
    end else begin
      if (mesh_take) begin
        mesh_row[mesh_request_tail%MESH_DEPTH] <= mesh_req_row;
        mesh_burst[mesh_request_tail%MESH_DEPTH] <= mesh_req_burst;
        mesh_request_tail <= mesh_request_tail + 1;
      end
      if (ar_fire && ar_mesh) begin
        mesh_request_head <= mesh_request_head + 1;
        mesh_address[mesh_address_tail%MESH_DEPTH] <= m_axi_araddr;
        mesh_address_tail <= mesh_address_tail + 1;
      end
      if (r_done && r_mesh) begin
        mesh_address_head <= mesh_address_head + 1;
      end
    end
  end

  // FILL REQUESTS
  // A request is pending from its handshake to its fill_done, issued from
  // its AR to its fill_done, and complete once its last beat is in.
  logic pending[MAX_READ_BURSTS];
  logic issued[MAX_READ_BURSTS];
  logic complete[MAX_READ_BURSTS];
  logic [`ATW_LDC_LINE_ROW_W-1:0] fill_row[MAX_READ_BURSTS];
  logic [`ATW_LDC_LINE_COLUMN_W-1:0] fill_column[MAX_READ_BURSTS];
  logic [FILL_ID_W-1:0] fill_order[MAX_READ_BURSTS];
  int fill_order_tail;
  int fill_order_head;
  int pending_count;
  logic done_cancel;
  logic [FILL_ID_W-1:0] ar_fill_id;
  logic [ADDR_W-1:0] fill_expected_address;
  logic [FILL_ID_W-1:0] order_head_id;
  logic [FILL_ID_W-1:0] order_next_id;

  assign ar_fill_id = m_axi_arid[FILL_ID_W-1:0];
  assign done_cancel = fill_done_valid && !issued[fill_done_id];
  assign fill_expected_address = cfg_src_base
      + ADDR_W'(fill_row[ar_fill_id]) * ADDR_W'(cfg_src_pitch)
      + ADDR_W'({fill_column[ar_fill_id], 6'd0});
  assign order_head_id = fill_order[fill_order_head%MAX_READ_BURSTS];
  assign order_next_id = fill_order[(fill_order_head+int'(ar_fire&&!ar_mesh))%MAX_READ_BURSTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < MAX_READ_BURSTS; id++) begin
        pending[id]  <= 1'b0;
        issued[id]   <= 1'b0;
        complete[id] <= 1'b0;
      end
      fill_order_tail <= 0;
      fill_order_head <= 0;
      pending_count   <= 0;
    end else begin
      if (fill_take) begin
        pending[fill_req_id] <= 1'b1;
        fill_row[fill_req_id] <= fill_req_row;
        fill_column[fill_req_id] <= fill_req_column;
        fill_order[fill_order_tail%MAX_READ_BURSTS] <= fill_req_id;
        fill_order_tail <= fill_order_tail + 1;
      end
      if (ar_fire && !ar_mesh) begin
        issued[ar_fill_id] <= 1'b1;
      end
      if (r_done && !r_mesh) begin
        complete[m_axi_rid[FILL_ID_W-1:0]] <= 1'b1;
      end
      if (fill_done_valid) begin
        pending[fill_done_id]  <= 1'b0;
        issued[fill_done_id]   <= 1'b0;
        complete[fill_done_id] <= 1'b0;
      end
      fill_order_head <= fill_order_head + int'(ar_fire && !ar_mesh) + int'(done_cancel);
      pending_count   <= pending_count + int'(fill_take) - int'(fill_done_valid);
    end
  end

  // PREVIOUS CYCLE
  // Copies of the last sample
  localparam int MESH_REQUEST_W = `ATW_LDC_MESH_ROW_W + `ATW_LDC_MESH_BURST_W;
  localparam int FILL_REQUEST_W = FILL_ID_W + `ATW_LDC_LINE_ROW_W + `ATW_LDC_LINE_COLUMN_W;
  localparam int AR_W = ID_W + ADDR_W + 8 + 3 + 2 + 4 + 3;

  logic [MESH_REQUEST_W-1:0] mesh_request;
  logic [FILL_REQUEST_W-1:0] fill_request;
  logic [AR_W-1:0] ar_payload;

  assign mesh_request = {mesh_req_row, mesh_req_burst};
  assign fill_request = {fill_req_id, fill_req_row, fill_req_column};
  assign ar_payload = {
    m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot
  };

  logic rst_n_reg;
  logic mesh_request_wait_reg;
  logic fill_request_wait_reg;
  logic ar_wait_reg;
  logic r_wait_reg;
  logic r_fill_reg;  // fill beat taken
  logic r_mesh_reg;  // mesh beat taken
  logic r_fill_done_reg;  // last beat of a fill taken
  logic r_error_done_reg;  // last beat of an errored burst taken
  logic ar_fill_reg;
  logic ar_mesh_reg;
  logic [MESH_REQUEST_W-1:0] mesh_request_reg;
  logic [FILL_REQUEST_W-1:0] fill_request_reg;
  logic [AR_W-1:0] ar_payload_reg;
  logic [ID_W-1:0] rid_reg;
  logic rlast_reg;
  logic [1:0] rresp_reg;
  logic [AXI_DATA_WIDTH-1:0] rdata_reg;
  logic [2:0] r_beat_expected_reg;
  logic r_burst_error_reg;
  logic r_mesh_burst_reg;
  logic [ADDR_W-1:0] r_burst_address_reg;

  always_ff @(posedge clk) begin
    rst_n_reg           <= rst_n;
    mesh_request_reg    <= mesh_request;
    fill_request_reg    <= fill_request;
    ar_payload_reg      <= ar_payload;
    rid_reg             <= m_axi_rid;
    rlast_reg           <= m_axi_rlast;
    rresp_reg           <= m_axi_rresp;
    rdata_reg           <= m_axi_rdata;
    r_beat_expected_reg <= r_beat_expected;
    r_burst_error_reg   <= r_burst_error;
    r_mesh_burst_reg    <= r_mesh;
    r_burst_address_reg <= r_burst_address;
    if (!rst_n) begin
      mesh_request_wait_reg <= 1'b0;
      fill_request_wait_reg <= 1'b0;
      ar_wait_reg           <= 1'b0;
      r_wait_reg            <= 1'b0;
      r_fill_reg            <= 1'b0;
      r_mesh_reg            <= 1'b0;
      r_fill_done_reg       <= 1'b0;
      r_error_done_reg      <= 1'b0;
      ar_fill_reg           <= 1'b0;
      ar_mesh_reg           <= 1'b0;
    end else begin
      mesh_request_wait_reg <= mesh_req_valid && !mesh_req_ready;
      fill_request_wait_reg <= fill_req_valid && !fill_req_ready;
      ar_wait_reg           <= m_axi_arvalid && !m_axi_arready;
      r_wait_reg            <= m_axi_rvalid && !m_axi_rready;
      r_fill_reg            <= r_fire && !r_mesh;
      r_mesh_reg            <= r_fire && r_mesh;
      r_fill_done_reg       <= r_done && !r_mesh;
      r_error_done_reg      <= r_done && r_burst_error;
      ar_fill_reg           <= ar_fire && !ar_mesh;
      ar_mesh_reg           <= ar_fire && ar_mesh;
    end
  end

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axi_arvalid && !m_axi_rready && !mesh_req_ready
      && !fill_req_ready && !fill_done_valid && !fill_beat_valid && !mesh_data_valid && !ev_read_error
      && !ev_fill_issued && !ev_mesh_issued && fetch_idle)
  else $error("atw_ldc_fetch: port active or not idle after reset");

  // REQUEST HANDSHAKES
  a_mesh_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) mesh_request_wait_reg
      |-> mesh_req_valid && (mesh_request == mesh_request_reg))
  else $error("atw_ldc_fetch: mesh request dropped or changed before ready");

  a_fill_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) fill_request_wait_reg
      |-> fill_req_valid && (fill_request == fill_request_reg))
  else $error("atw_ldc_fetch: fill request dropped or changed before ready");

  a_fill_request_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) fill_take |-> !pending[fill_req_id])
  else $error("atw_ldc_fetch: fill request on id %0d, which is still pending", fill_req_id);

  a_mesh_request_reaches_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mesh_request_tail - mesh_request_head) <= ADDRESS_PIPELINE)
  else
    $error(
        "atw_ldc_fetch: %0d accepted mesh requests not on AR", mesh_request_tail - mesh_request_head
    );

  // AR CHANNEL
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) ar_wait_reg
      |-> m_axi_arvalid && (ar_payload == ar_payload_reg))
  else $error("atw_ldc_fetch: AR dropped or changed before ARREADY");

  a_ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> (int'(m_axi_arlen) == BEATS - 1)
      && (m_axi_arsize == 3'($clog2(
      AXI_DATA_WIDTH / 8
  ))) && (m_axi_arburst == `ATW_LDC_AXI_BURST_INCR) && (m_axi_arcache == `ATW_LDC_AXI_CACHE) &&
      (m_axi_arprot == `ATW_LDC_AXI_PROT))
  else
    $error(
        "atw_ldc_fetch: AR length %0d size %0d burst %0d", m_axi_arlen, m_axi_arsize, m_axi_arburst
    );

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid
      |-> (m_axi_araddr[5:0] == 6'd0) && ({1'b0, m_axi_araddr[11:0]} + 13'd64 <= 13'h1000))
  else $error("atw_ldc_fetch: AR address %h not 64-byte aligned or crosses 4 KB", m_axi_araddr);

  a_ar_id_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> int'(m_axi_arid) <= MAX_READ_BURSTS)
  else $error("atw_ldc_fetch: AR id %0d out of range", m_axi_arid);

  a_in_flight_limit :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= MAX_READ_BURSTS)
  else $error("atw_ldc_fetch: %0d bursts in flight", in_flight);

  a_fill_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire && !ar_mesh
      |-> (id_outstanding[m_axi_arid] == 0) && pending[ar_fill_id] && !issued[ar_fill_id])
  else $error("atw_ldc_fetch: AR on fill id %0d, not pending or already in flight", m_axi_arid);

  a_fill_address :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire && !ar_mesh
      |-> m_axi_araddr == fill_expected_address)
  else
    $error(
        "atw_ldc_fetch: fill %0d at %h, expected %h",
        ar_fill_id,
        m_axi_araddr,
        fill_expected_address
    );

  a_fill_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire && !ar_mesh
      |-> (fill_order_tail != fill_order_head) && (ar_fill_id == order_head_id))
  else $error("atw_ldc_fetch: fill %0d issued out of request order", ar_fill_id);

  a_mesh_address :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire && ar_mesh
      |-> (mesh_request_tail != mesh_request_head) && (m_axi_araddr == mesh_expected_address))
  else $error("atw_ldc_fetch: mesh AR at %h, expected %h", m_axi_araddr, mesh_expected_address);

  a_no_fill_ar_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush && !(m_axi_arvalid && !m_axi_arready)
      |=> !(m_axi_arvalid && !ar_mesh))
  else $error("atw_ldc_fetch: fill AR raised under flush");

  // R CHANNEL
  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_reg |-> m_axi_rready)
  else $error("atw_ldc_fetch: RREADY low out of reset");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n) r_wait_reg |-> m_axi_rvalid
      && ({m_axi_rid, m_axi_rlast, m_axi_rresp, m_axi_rdata}
      == {rid_reg, rlast_reg, rresp_reg, rdata_reg}))
  else $error("atw_ldc_fetch: R beat dropped or changed before RREADY");

  a_r_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> id_outstanding[m_axi_rid] != 0)
  else $error("atw_ldc_fetch: R beat on id %0d with nothing outstanding", m_axi_rid);

  a_rlast_exact :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire
      |-> m_axi_rlast == (int'(r_beat_expected) == BEATS - 1))
  else
    $error(
        "atw_ldc_fetch: RLAST %0d on beat %0d of id %0d", m_axi_rlast, r_beat_expected, m_axi_rid
    );

  // FORWARDED BEATS
  a_fill_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_reg |-> fill_beat_valid == r_fill_reg)
  else $error("atw_ldc_fetch: fill beat not forwarded once");

  a_fill_beat_fields :
  assert property (@(posedge clk) disable iff (!rst_n) r_fill_reg
      |-> (fill_beat_id == rid_reg[FILL_ID_W-1:0]) && (fill_beat_index == r_beat_expected_reg)
      && (fill_beat_data == rdata_reg))
  else
    $error("atw_ldc_fetch: fill beat %0d of id %0d forwarded wrong", fill_beat_index, fill_beat_id);

  a_mesh_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_reg |-> mesh_data_valid == r_mesh_reg)
  else $error("atw_ldc_fetch: mesh beat not forwarded once");

  a_mesh_beat_fields :
  assert property (@(posedge clk) disable iff (!rst_n) r_mesh_reg |-> (mesh_data == rdata_reg)
      && (mesh_data_error == rresp_reg[1]) && (mesh_data_last == rlast_reg))
  else $error("atw_ldc_fetch: mesh beat forwarded wrong");

  // FILL ANSWERS
  a_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done_valid |-> pending[fill_done_id])
  else $error("atw_ldc_fetch: fill_done on id %0d, which has no request", fill_done_id);

  a_done_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done_valid && issued[fill_done_id]
      |-> complete[fill_done_id])
  else $error("atw_ldc_fetch: fill_done on id %0d before its last beat", fill_done_id);

  a_done_error :
  assert property (@(posedge clk) disable iff (!rst_n) r_fill_done_reg |-> fill_done_valid
      && (fill_done_id == rid_reg[FILL_ID_W-1:0]) && (fill_done_error == r_burst_error_reg))
  else $error("atw_ldc_fetch: completion of id %0d not reported with its error", rid_reg);

  a_cancel_only_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) cancel |-> flush && cancel_ready)
  else $error("atw_ldc_fetch: fill cancelled outside flush or with the cancel queue full");

  a_cancel_clean :
  assert property (@(posedge clk) disable iff (!rst_n) done_cancel |-> !fill_done_error
      && (fill_order_tail != fill_order_head) && (fill_done_id == order_next_id))
  else $error("atw_ldc_fetch: cancel of id %0d out of order or with an error", fill_done_id);

  // EVENTS
  a_error_event :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_reg |-> ev_read_error == r_error_done_reg)
  else $error("atw_ldc_fetch: read error event not once per errored burst");

  a_error_event_fields :
  assert property (@(posedge clk) disable iff (!rst_n) r_error_done_reg
      |-> (ev_read_error_mesh == r_mesh_burst_reg) && (ev_read_error_address == r_burst_address_reg))
  else
    $error(
        "atw_ldc_fetch: read error event at %h with a wrong address or kind", ev_read_error_address
    );

  a_issue_events :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_reg
      |-> (ev_fill_issued == ar_fill_reg) && (ev_mesh_issued == ar_mesh_reg))
  else $error("atw_ldc_fetch: issue event does not match an AR handshake");

  // IDLE
  a_idle_exact :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_idle |-> !m_axi_arvalid && (in_flight == 0)
      && (pending_count == 0) && (mesh_request_tail == mesh_request_head))
  else
    $error(
        "atw_ldc_fetch: idle with %0d bursts in flight and %0d fills pending",
        in_flight,
        pending_count
    );

endmodule

bind atw_ldc_fetch atw_ldc_fetch_chk #(
    .AXI_DATA_WIDTH (AXI_DATA_WIDTH),
    .AXI_ADDR_WIDTH (AXI_ADDR_WIDTH),
    .MAX_READ_BURSTS(MAX_READ_BURSTS)
) u_atw_ldc_fetch_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg_src_base         (cfg_src_base),
    .cfg_src_pitch        (cfg_src_pitch),
    .cfg_mesh_base        (cfg_mesh_base),
    .cfg_mesh_pitch       (cfg_mesh_pitch),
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
    .fetch_idle           (fetch_idle),
    .cancel               (cancel),
    .cancel_ready         (cancel_ready)
);
