// Bound checker for the AXI4 master protocol at the engine's ports.
module atw_axi_chk #(
    parameter int AXI_DATA_WIDTH  = 128,
    parameter int AXI_ADDR_WIDTH  = 40,
    parameter int MAX_READ_BURSTS = 32
) (
    input logic                             clk,
    input logic                             rst_n,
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
    input logic [$clog2(MAX_READ_BURSTS):0] m_axi_awid,
    input logic [       AXI_ADDR_WIDTH-1:0] m_axi_awaddr,
    input logic [                      7:0] m_axi_awlen,
    input logic [                      2:0] m_axi_awsize,
    input logic [                      1:0] m_axi_awburst,
    input logic [                      3:0] m_axi_awcache,
    input logic [                      2:0] m_axi_awprot,
    input logic                             m_axi_awvalid,
    input logic                             m_axi_awready,
    input logic [       AXI_DATA_WIDTH-1:0] m_axi_wdata,
    input logic [     AXI_DATA_WIDTH/8-1:0] m_axi_wstrb,
    input logic                             m_axi_wlast,
    input logic                             m_axi_wvalid,
    input logic                             m_axi_wready,
    input logic [$clog2(MAX_READ_BURSTS):0] m_axi_bid,
    input logic                             m_axi_bvalid,
    input logic                             m_axi_bready
);

  localparam int ID_W = $clog2(MAX_READ_BURSTS) + 1;
  localparam int IDS = 1 << ID_W;
  localparam int BYTES = AXI_DATA_WIDTH / 8;
  localparam logic [7:0] READ_LEN = 8'(64 / BYTES - 1);
  localparam logic [2:0] FULL_SIZE = 3'($clog2(BYTES));
  localparam int WRITE_QUEUE = 64;
  localparam int WRITE_POINTER_W = $clog2(WRITE_QUEUE);
  localparam int PAGE = 4096;

  logic ar_fire;
  logic r_done;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_done  = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  // READ BOOKKEEPING
  logic [7:0] id_outstanding[IDS];
  logic [7:0] reads_outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) id_outstanding[id] <= '0;
      reads_outstanding <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        id_outstanding[id] <= id_outstanding[id]
            + 8'(ar_fire && (m_axi_arid == ID_W'(id)))
            - 8'(r_done && (m_axi_rid == ID_W'(id)));
      end
      reads_outstanding <= reads_outstanding + 8'(ar_fire) - 8'(r_done);
    end
  end

  // WRITE BOOKKEEPING
  // Lengths of accepted AWs wait here until their W burst is complete.
  logic [7:0] write_length[WRITE_QUEUE];
  logic [WRITE_POINTER_W-1:0] write_head;
  logic [WRITE_POINTER_W-1:0] write_tail;
  logic [WRITE_POINTER_W:0] writes_without_data;
  logic [7:0] write_beat;
  logic [7:0] writes_without_response;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_head              <= '0;
      write_tail              <= '0;
      writes_without_data     <= '0;
      write_beat              <= '0;
      writes_without_response <= '0;
    end else begin
      if (aw_fire) begin
        write_length[write_tail] <= m_axi_awlen;
        write_tail <= write_tail + 1'b1;
      end
      if (w_fire) begin
        write_beat <= m_axi_wlast ? 8'd0 : write_beat + 8'd1;
      end
      if (w_fire && m_axi_wlast) begin
        write_head <= write_head + 1'b1;
      end
      writes_without_data <= writes_without_data + (WRITE_POINTER_W + 1)'(aw_fire)
          - (WRITE_POINTER_W + 1)'(w_fire && m_axi_wlast);
      writes_without_response <= writes_without_response + 8'(w_fire && m_axi_wlast) - 8'(b_fire);
    end
  end

  // VALID HELD, PAYLOAD STABLE
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid
      && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arsize
  ) && $stable(
      m_axi_arburst
  ) && $stable(
      m_axi_arcache
  ) && $stable(
      m_axi_arprot
  ))
  else $error("axi: AR dropped or changed before ARREADY");

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid
      && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awsize
  ) && $stable(
      m_axi_awburst
  ) && $stable(
      m_axi_awcache
  ) && $stable(
      m_axi_awprot
  ))
  else $error("axi: AW dropped or changed before AWREADY");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid
      && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ))
  else $error("axi: W dropped or changed before WREADY");

  // READ ATTRIBUTES
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> (m_axi_arlen == READ_LEN)
      && (m_axi_arsize == FULL_SIZE) && (m_axi_arburst == 2'b01) && (m_axi_arcache == 4'b0011)
      && (m_axi_arprot == 3'b000) && (m_axi_araddr[5:0] == 6'd0))
  else $error("axi: AR is not an aligned 64-byte INCR burst");

  a_ar_id_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> int'(m_axi_arid) <= MAX_READ_BURSTS)
  else $error("axi: ARID %0d out of range", m_axi_arid);

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid
      |-> int'(m_axi_araddr[11:0]) + (int'(m_axi_arlen) + 1) * BYTES <= PAGE)
  else $error("axi: AR at %h crosses 4 KB", m_axi_araddr);

  a_reads_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(reads_outstanding) <= MAX_READ_BURSTS)
  else $error("axi: %0d reads outstanding", reads_outstanding);

  a_rid_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> id_outstanding[m_axi_rid] != 0)
  else $error("axi: RID %0d with nothing outstanding", m_axi_rid);

  // WRITE ATTRIBUTES
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> (m_axi_awid == '0)
      && (m_axi_awsize == FULL_SIZE) && (m_axi_awburst == 2'b01) && (m_axi_awcache == 4'b0011)
      && (m_axi_awprot == 3'b000))
  else $error("axi: AW attributes wrong");

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid
      |-> int'(m_axi_awaddr[11:0]) + (int'(m_axi_awlen) + 1) * BYTES <= PAGE)
  else $error("axi: AW at %h crosses 4 KB", m_axi_awaddr);

  a_wstrb_full :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> &m_axi_wstrb)
  else $error("axi: WSTRB not all ones");

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> writes_without_data != 0)
  else $error("axi: W beat without an accepted AW");

  a_wlast_position :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && (writes_without_data != 0)
      |-> m_axi_wlast == (write_beat == write_length[write_head]))
  else
    $error("axi: WLAST on beat %0d of a %0d-beat burst", write_beat, write_length[write_head] + 1);

  a_write_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(writes_without_data) < WRITE_QUEUE)
  else $error("axi: checker write queue overflow");

  a_bid_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> (writes_without_response != 0)
      && (m_axi_bid == '0))
  else $error("axi: B response with nothing outstanding or a wrong BID");

endmodule

bind atw_top atw_axi_chk #(
    .AXI_DATA_WIDTH (AXI_DATA_WIDTH),
    .AXI_ADDR_WIDTH (AXI_ADDR_WIDTH),
    .MAX_READ_BURSTS(MAX_READ_BURSTS)
) u_atw_axi_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready)
);
