// Reset of the gate netlist from unknown register and memory contents.
`timescale 1ps / 100fs

module atw_gate_reset_tb;

  localparam real CLOCK_PERIOD = 2353.0;
  localparam real DISPLAY_PERIOD = 6734.0;
  localparam real DISPLAY_PHASE = 1021.0;

  localparam int RESET_CYCLES = 16;
  localparam int DISPLAY_RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 500;
  localparam int LINE_CYCLES = 8;
  localparam int FRAME_LINES = 24;
  localparam int READ_CYCLE = 40;
  localparam int APB_TIMEOUT = 32;

  localparam int AXI_DATA_WIDTH = 128;
  localparam int AXI_ADDR_WIDTH = 40;
  localparam int AXI_ID_WIDTH = 6;
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [31:0] ID_VALUE = 32'h4154_5701;

  // CLOCKS
  logic clk = 1'b0;
  logic display_clk = 1'b0;

  always #(CLOCK_PERIOD / 2.0) clk = ~clk;

  initial begin
    #(DISPLAY_PHASE);
    forever #(DISPLAY_PERIOD / 2.0) display_clk = ~display_clk;
  end

  // DUT PORTS
  logic                        rst_n = 1'b0;
  logic                        display_rst_n = 1'b0;

  logic                        s_apb_psel = 1'b0;
  logic                        s_apb_penable = 1'b0;
  logic                        s_apb_pwrite = 1'b0;
  logic [                11:0] s_apb_paddr = '0;
  logic [                31:0] s_apb_pwdata = '0;
  logic [                 3:0] s_apb_pstrb = '0;
  logic [                 2:0] s_apb_pprot = '0;
  wire  [                31:0] s_apb_prdata;
  wire                         s_apb_pready;
  wire                         s_apb_pslverr;

  logic                        s_axis_pose_tvalid = 1'b0;
  wire                         s_axis_pose_tready;
  logic [               127:0] s_axis_pose_tdata = '0;
  logic                        s_axis_pose_tlast = 1'b0;

  logic                        display_vsync = 1'b0;
  logic [                11:0] display_line = '0;

  wire  [    AXI_ID_WIDTH-1:0] m_axi_arid;
  wire  [  AXI_ADDR_WIDTH-1:0] m_axi_araddr;
  wire  [                 7:0] m_axi_arlen;
  wire  [                 2:0] m_axi_arsize;
  wire  [                 1:0] m_axi_arburst;
  wire  [                 3:0] m_axi_arcache;
  wire  [                 2:0] m_axi_arprot;
  wire                         m_axi_arvalid;
  logic                        m_axi_arready = 1'b1;
  logic [    AXI_ID_WIDTH-1:0] m_axi_rid = '0;
  logic [  AXI_DATA_WIDTH-1:0] m_axi_rdata = '0;
  logic [                 1:0] m_axi_rresp = '0;
  logic                        m_axi_rlast = 1'b0;
  logic                        m_axi_rvalid = 1'b0;
  wire                         m_axi_rready;

  wire  [    AXI_ID_WIDTH-1:0] m_axi_awid;
  wire  [  AXI_ADDR_WIDTH-1:0] m_axi_awaddr;
  wire  [                 7:0] m_axi_awlen;
  wire  [                 2:0] m_axi_awsize;
  wire  [                 1:0] m_axi_awburst;
  wire  [                 3:0] m_axi_awcache;
  wire  [                 2:0] m_axi_awprot;
  wire                         m_axi_awvalid;
  logic                        m_axi_awready = 1'b1;
  wire  [  AXI_DATA_WIDTH-1:0] m_axi_wdata;
  wire  [AXI_DATA_WIDTH/8-1:0] m_axi_wstrb;
  wire                         m_axi_wlast;
  wire                         m_axi_wvalid;
  logic                        m_axi_wready = 1'b1;
  logic [    AXI_ID_WIDTH-1:0] m_axi_bid = '0;
  logic [                 1:0] m_axi_bresp = '0;
  logic                        m_axi_bvalid = 1'b0;
  wire                         m_axi_bready;

  wire                         band_done_valid;
  wire  [                 5:0] band_done_band;
  wire  [                 3:0] band_done_status;
  wire                         irq;

  atw_top dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_pprot       (s_apb_pprot),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pready      (s_apb_pready),
      .s_apb_pslverr     (s_apb_pslverr),
      .s_axis_pose_tvalid(s_axis_pose_tvalid),
      .s_axis_pose_tready(s_axis_pose_tready),
      .s_axis_pose_tdata (s_axis_pose_tdata),
      .s_axis_pose_tlast (s_axis_pose_tlast),
      .display_clk       (display_clk),
      .display_rst_n     (display_rst_n),
      .display_vsync     (display_vsync),
      .display_line      (display_line),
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
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .band_done_valid   (band_done_valid),
      .band_done_band    (band_done_band),
      .band_done_status  (band_done_status),
      .irq               (irq)
  );

  // DISPLAY CONTROLLER
  // Lines of eight display cycles keep the crossing busy through the whole check window.
  int display_cycle = 0;

  always @(posedge display_clk) begin
    if (!display_rst_n) begin
      display_cycle <= 0;
      display_vsync <= 1'b0;
      display_line  <= '0;
    end else begin
      display_cycle <= display_cycle + 1;
      if (display_cycle % LINE_CYCLES == LINE_CYCLES - 1) begin
        if (display_line == FRAME_LINES - 1) begin
          display_line  <= '0;
          display_vsync <= 1'b1;
        end else begin
          display_line  <= display_line + 1'b1;
          display_vsync <= 1'b0;
        end
      end else begin
        display_vsync <= 1'b0;
      end
    end
  end

  // RESET
  // Both resets start at time 0 and each is released on its own clock after its own count. Each
  // count spans more than SYNC_STAGES + 3 cycles of the other clock.
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == RESET_CYCLES - 1) rst_n <= 1'b1;
  end

  initial begin
    repeat (DISPLAY_RESET_CYCLES) @(posedge display_clk);
    display_rst_n <= 1'b1;
  end

  // CHECKS
  // Outputs are sampled half a cycle after every rising edge from the end of rst_n on, which also
  // covers the cycles in which the display side is still in reset.
  int errors = 0;
  int checked_cycles = 0;

  task automatic check_known(input string name, input logic value);
    if ($isunknown(value)) begin
      errors++;
      $error("cycle %0d: %s is %b after reset", cycle, name, value);
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      check_known("s_apb_pready", s_apb_pready);
      check_known("s_apb_pslverr", s_apb_pslverr);
      check_known("s_axis_pose_tready", s_axis_pose_tready);
      check_known("m_axi_arvalid", m_axi_arvalid);
      check_known("m_axi_rready", m_axi_rready);
      check_known("m_axi_awvalid", m_axi_awvalid);
      check_known("m_axi_wvalid", m_axi_wvalid);
      check_known("m_axi_wlast", m_axi_wlast);
      check_known("m_axi_bready", m_axi_bready);
      check_known("band_done_valid", band_done_valid);
      check_known("irq", irq);

      // The engine is not enabled, so no transfer or interrupt may start
      if (m_axi_arvalid === 1'b1 || m_axi_awvalid === 1'b1 || m_axi_wvalid === 1'b1) begin
        errors++;
        $error("cycle %0d: AXI VALID asserted while the engine is disabled", cycle);
      end
      if (band_done_valid === 1'b1 || irq === 1'b1) begin
        errors++;
        $error("cycle %0d: band_done_valid or irq asserted while the engine is disabled", cycle);
      end
      checked_cycles++;
    end
  end

  // APB READ
  // The transfer completes at the first rising edge of the access phase with PREADY high, so
  // PREADY and the read data are taken half a cycle before it.
  task automatic apb_read(input logic [11:0] address, output logic [31:0] data,
                          output logic slverr);
    bit completed = 0;
    @(posedge clk);
    s_apb_psel    <= 1'b1;
    s_apb_pwrite  <= 1'b0;
    s_apb_paddr   <= address;
    s_apb_penable <= 1'b0;
    @(posedge clk);
    s_apb_penable <= 1'b1;
    for (int waited = 0; waited < APB_TIMEOUT && !completed; waited++) begin
      @(negedge clk);
      completed = s_apb_pready === 1'b1;
    end
    data   = s_apb_prdata;
    slverr = s_apb_pslverr;
    @(posedge clk);
    s_apb_psel    <= 1'b0;
    s_apb_penable <= 1'b0;
    if (!completed) begin
      errors++;
      $error("APB read of 0x%03h not completed within %0d cycles", address, APB_TIMEOUT);
    end
  endtask

  // SEQUENCE
  // One read of ID in the check window makes PREADY, PSLVERR and PRDATA move after reset.
  initial begin
    logic [31:0] data;
    logic        slverr;

    wait (rst_n && display_rst_n);
    repeat (READ_CYCLE) @(posedge clk);
    if (s_axis_pose_tready !== 1'b1) begin
      errors++;
      $error("pose TREADY is %b after reset", s_axis_pose_tready);
    end

    apb_read(REG_ID, data, slverr);
    if (data !== ID_VALUE || slverr !== 1'b0) begin
      errors++;
      $error("ID read gives 0x%08h with PSLVERR %b", data, slverr);
    end

    wait (checked_cycles >= CHECK_CYCLES);
    if (errors == 0) begin
      $display("PASS gate_reset: %0d cycles checked after reset", checked_cycles);
    end else begin
      $display("FAIL gate_reset: %0d errors", errors);
    end
    $finish;
  end

endmodule
