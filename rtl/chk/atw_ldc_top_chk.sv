// Bound checker for the lens corrector's APB and AXI ports.
`include "atw_ldc_defines.vh"

module atw_ldc_top_chk #(
    parameter int AXI_DATA_WIDTH  = 128,
    parameter int AXI_ADDR_WIDTH  = 40,
    parameter int MAX_READ_BURSTS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic unit_rst_n,

    // Active configuration
    input logic [      AXI_ADDR_WIDTH-1:0] cfg_src_base,
    input logic [    `ATW_LDC_PITCH_W-1:0] cfg_src_pitch,
    input logic [    `ATW_LDC_COORD_W-1:0] cfg_src_width,
    input logic [    `ATW_LDC_COORD_W-1:0] cfg_src_height,
    input logic [    `ATW_LDC_COORD_W-1:0] cfg_out_width,
    input logic [    `ATW_LDC_COORD_W-1:0] cfg_out_height,
    input logic [      AXI_ADDR_WIDTH-1:0] cfg_mesh_base,
    input logic [    `ATW_LDC_PITCH_W-1:0] cfg_mesh_pitch,
    input logic [`ATW_LDC_GRID_LOG2_W-1:0] cfg_grid_log2,

    // APB
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pready,
    input logic s_apb_pslverr,

    // AXI reads
    input logic [$clog2(MAX_READ_BURSTS):0] m_axi_arid,
    input logic [       AXI_ADDR_WIDTH-1:0] m_axi_araddr,
    input logic [                      7:0] m_axi_arlen,
    input logic [                      2:0] m_axi_arsize,
    input logic [                      1:0] m_axi_arburst,
    input logic [                      3:0] m_axi_arcache,
    input logic [                      2:0] m_axi_arprot,
    input logic                             m_axi_arvalid,
    input logic                             m_axi_arready,
    input logic [$clog2(MAX_READ_BURSTS):0] m_axi_rid,
    input logic                             m_axi_rlast,
    input logic                             m_axi_rvalid,
    input logic                             m_axi_rready,

    // Abort and the units' idle reports
    input logic                                  ev_abort_done,
    input logic                                  mesh_idle,
    input logic                                  cache_idle,
    input logic                                  fetch_idle,
    input logic                                  mesh_req_valid,
    input logic                                  fill_req_valid,
    input logic                                  cache_queue_empty,
    input logic [2**$clog2(MAX_READ_BURSTS)-1:0] cache_fill_busy
);

  localparam int AW = AXI_ADDR_WIDTH;
  localparam int ID_W = $clog2(MAX_READ_BURSTS) + 1;
  localparam int IDS = 1 << ID_W;
  localparam int BYTES = AXI_DATA_WIDTH / 8;
  localparam logic [7:0] READ_LEN = 8'(64 / BYTES - 1);
  localparam logic [2:0] FULL_SIZE = 3'($clog2(BYTES));
  localparam logic [ID_W-1:0] MESH_ID = ID_W'(MAX_READ_BURSTS);
  localparam int COMMIT_WAIT_STATES = 8;

  // RESETS
  a_arvalid_low_in_reset :
  assert property (@(posedge clk) !rst_n || !unit_rst_n |=> !m_axi_arvalid && !m_axi_rready)
  else $error("atw_ldc_top: ARVALID or RREADY high in reset");

  a_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_apb_pready)
  else $error("atw_ldc_top: PREADY high in reset");

  // APB
  logic       access_phase;
  logic [4:0] wait_states;

  assign access_phase = s_apb_psel && s_apb_penable;

  always_ff @(posedge clk) begin
    if (!rst_n) wait_states <= '0;
    else if (access_phase && !s_apb_pready) wait_states <= wait_states + 5'd1;
    else wait_states <= '0;
  end

  a_pready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready |-> access_phase)
  else $error("atw_ldc_top: PREADY outside the access phase");

  a_pslverr_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> access_phase)
  else $error("atw_ldc_top: PSLVERR outside the access phase");

  a_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) int'(wait_states) <= COMMIT_WAIT_STATES)
  else $error("atw_ldc_top: APB access held for more than %0d wait states", COMMIT_WAIT_STATES);

  // AXI BOOKKEEPING
  logic       ar_fire;
  logic       r_fire;
  logic       r_done;
  logic [7:0] id_outstanding    [IDS];
  logic [7:0] id_beat           [IDS];
  logic [7:0] reads_outstanding;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;
  assign r_done  = r_fire && m_axi_rlast;

  // Only the entries of this cycle's IDs are written, which keeps the checker cheap to simulate.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        id_outstanding[id] <= '0;
        id_beat[id]        <= '0;
      end
      reads_outstanding <= '0;
    end else begin
      if (ar_fire && !(r_done && (m_axi_rid == m_axi_arid))) begin
        id_outstanding[m_axi_arid] <= id_outstanding[m_axi_arid] + 8'd1;
      end
      if (r_done && !(ar_fire && (m_axi_rid == m_axi_arid))) begin
        id_outstanding[m_axi_rid] <= id_outstanding[m_axi_rid] - 8'd1;
      end
      if (r_fire) begin
        id_beat[m_axi_rid] <= m_axi_rlast ? 8'd0 : id_beat[m_axi_rid] + 8'd1;
      end
      reads_outstanding <= reads_outstanding + 8'(ar_fire) - 8'(r_done);
    end
  end

  // AXI READ ADDRESS
  // One $stable of the whole payload, which the simulator runs several times faster than one per
  // signal.
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize,
      m_axi_arburst, m_axi_arcache, m_axi_arprot}
  ))
  else $error("atw_ldc_top: AR dropped or changed before ARREADY");

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> (m_axi_arlen == READ_LEN)
      && (m_axi_arsize == FULL_SIZE) && (m_axi_arburst == `ATW_LDC_AXI_BURST_INCR)
      && (m_axi_arcache == `ATW_LDC_AXI_CACHE) && (m_axi_arprot == `ATW_LDC_AXI_PROT))
  else
    $error(
        "atw_ldc_top: AR len %0d size %0d burst %0d cache %h prot %h",
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arcache,
        m_axi_arprot
    );

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_araddr[5:0] == 6'd0)
  else $error("atw_ldc_top: AR at %h is not 64-byte aligned", m_axi_araddr);

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid
      |-> int'(m_axi_araddr[11:0]) + (int'(m_axi_arlen) + 1) * BYTES <= 4096)
  else $error("atw_ldc_top: AR at %h crosses 4 KB", m_axi_araddr);

  a_ar_id_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arid <= MESH_ID)
  else $error("atw_ldc_top: ARID %0d out of range", m_axi_arid);

  a_reads_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(reads_outstanding) <= MAX_READ_BURSTS)
  else $error("atw_ldc_top: %0d reads outstanding", reads_outstanding);

  a_fill_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && (m_axi_arid != MESH_ID)
      |-> id_outstanding[m_axi_arid] == 8'd0)
  else $error("atw_ldc_top: fill ID %0d reused while its burst is outstanding", m_axi_arid);

  // AXI READ DATA
  a_rready_high :
  assert property (@(posedge clk) rst_n && unit_rst_n ##1 rst_n && unit_rst_n |-> m_axi_rready)
  else $error("atw_ldc_top: RREADY low out of reset");

  a_rid_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> id_outstanding[m_axi_rid] != 0)
  else $error("atw_ldc_top: RID %0d with nothing outstanding", m_axi_rid);

  a_rlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire
      |-> m_axi_rlast == (id_beat[m_axi_rid] == READ_LEN))
  else $error("atw_ldc_top: RLAST wrong on beat %0d of ID %0d", id_beat[m_axi_rid], m_axi_rid);

  // READS INSIDE THE BUFFERS
  // A mesh burst lies in one of the NY rows of the mesh array, within the row's bursts, and a
  // line fill in one of the source rows, within the lines that hold the row's texels.
  localparam int EXT_W = AW + 2;

  logic [     12:0] grid_size;
  logic [      7:0] mesh_rows;
  logic [      7:0] mesh_columns;
  logic [EXT_W-1:0] mesh_end;
  logic [EXT_W-1:0] mesh_offset;
  logic [EXT_W-1:0] mesh_row_bytes;
  logic [EXT_W-1:0] source_end;
  logic [EXT_W-1:0] source_offset;
  logic [EXT_W-1:0] source_row_bytes;
  logic             is_mesh;
  logic             in_mesh;
  logic             in_source;

  assign grid_size = 13'd1 << cfg_grid_log2;
  assign mesh_rows = 8'(((13'(cfg_out_height) + grid_size - 13'd1) >> cfg_grid_log2) + 13'd1);
  assign mesh_columns = 8'(((13'(cfg_out_width) + grid_size - 13'd1) >> cfg_grid_log2) + 13'd1);
  assign mesh_end = EXT_W'(cfg_mesh_base) + EXT_W'(cfg_mesh_pitch) * EXT_W'(mesh_rows);
  assign mesh_offset = EXT_W'(m_axi_araddr) - EXT_W'(cfg_mesh_base);
  assign mesh_row_bytes = EXT_W'(64) * ((EXT_W'(mesh_columns) + EXT_W'(3)) >> 2);
  assign source_end = EXT_W'(cfg_src_base) + EXT_W'(cfg_src_pitch) * EXT_W'(cfg_src_height);
  assign source_offset = EXT_W'(m_axi_araddr) - EXT_W'(cfg_src_base);
  assign source_row_bytes = EXT_W'(64) * ((EXT_W'(cfg_src_width) + EXT_W'(15)) >> 4);
  assign is_mesh = m_axi_arid == MESH_ID;
  assign in_mesh = (m_axi_araddr >= cfg_mesh_base) && (cfg_mesh_pitch != '0)
      && (EXT_W'(m_axi_araddr) + EXT_W'(64) <= mesh_end)
      && (mesh_offset % EXT_W'(cfg_mesh_pitch) < mesh_row_bytes);
  assign in_source = (m_axi_araddr >= cfg_src_base) && (cfg_src_pitch != '0)
      && (EXT_W'(m_axi_araddr) + EXT_W'(64) <= source_end)
      && (source_offset % EXT_W'(cfg_src_pitch) < source_row_bytes);

  a_mesh_read_inside :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && is_mesh |-> in_mesh)
  else $error("atw_ldc_top: mesh burst at %h outside the mesh array", m_axi_araddr);

  a_fill_read_inside :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !is_mesh |-> in_source)
  else $error("atw_ldc_top: line fill at %h outside the source frame", m_axi_araddr);

  // ABORT
  // ABORT_DONE and its interrupt bit rise in the cycle after ev_abort_done. No read is outstanding
  // or presented on AR in either cycle, and in the first fetch is idle and the cache's request
  // queue and fill entries are empty.
  a_abort_done_no_reads :
  assert property (@(posedge clk) disable iff (!rst_n) ev_abort_done |->
      reads_outstanding == '0 && !m_axi_arvalid ##1 reads_outstanding == '0 && !m_axi_arvalid)
  else $error("atw_ldc_top: ABORT_DONE with %0d reads outstanding", reads_outstanding);

  a_abort_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n) ev_abort_done |->
      fetch_idle && cache_queue_empty && cache_fill_busy == '0)
  else $error("atw_ldc_top: ABORT_DONE with fetch or the cache still holding work");

  // A unit that reports itself idle offers no request. The abort proof assumes both rules.
  a_mesh_idle_no_request :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n) mesh_idle |-> !mesh_req_valid)
  else $error("atw_ldc_top: mesh request while the mesh unit reports idle");

  a_cache_idle_no_request :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n) cache_idle |-> !fill_req_valid)
  else $error("atw_ldc_top: fill request while the cache reports idle");

endmodule

bind atw_ldc_top atw_ldc_top_chk #(
    .AXI_DATA_WIDTH (AXI_DATA_WIDTH),
    .AXI_ADDR_WIDTH (AXI_ADDR_WIDTH),
    .MAX_READ_BURSTS(MAX_READ_BURSTS)
) u_top_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .unit_rst_n       (unit_rst_n),
    .cfg_src_base     (cfg_src_base),
    .cfg_src_pitch    (cfg_src_pitch),
    .cfg_src_width    (cfg_src_width),
    .cfg_src_height   (cfg_src_height),
    .cfg_out_width    (cfg_out_width),
    .cfg_out_height   (cfg_out_height),
    .cfg_mesh_base    (cfg_mesh_base),
    .cfg_mesh_pitch   (cfg_mesh_pitch),
    .cfg_grid_log2    (cfg_grid_log2),
    .s_apb_psel       (s_apb_psel),
    .s_apb_penable    (s_apb_penable),
    .s_apb_pready     (s_apb_pready),
    .s_apb_pslverr    (s_apb_pslverr),
    .m_axi_arid       (m_axi_arid),
    .m_axi_araddr     (m_axi_araddr),
    .m_axi_arlen      (m_axi_arlen),
    .m_axi_arsize     (m_axi_arsize),
    .m_axi_arburst    (m_axi_arburst),
    .m_axi_arcache    (m_axi_arcache),
    .m_axi_arprot     (m_axi_arprot),
    .m_axi_arvalid    (m_axi_arvalid),
    .m_axi_arready    (m_axi_arready),
    .m_axi_rid        (m_axi_rid),
    .m_axi_rlast      (m_axi_rlast),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rready     (m_axi_rready),
    .ev_abort_done    (ev_abort_done),
    .mesh_idle        (mesh_idle),
    .cache_idle       (cache_idle),
    .fetch_idle       (fetch_idle),
    .mesh_req_valid   (mesh_req_valid),
    .fill_req_valid   (fill_req_valid),
    .cache_queue_empty(u_cache.queue_empty),
    .cache_fill_busy  (u_cache.fill_busy)
);
