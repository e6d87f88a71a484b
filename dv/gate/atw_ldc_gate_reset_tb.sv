// Reset of the lens corrector's gate netlist from unknown register and memory contents.
`timescale 1ps / 100fs

module atw_ldc_gate_reset_tb;

  localparam real CLOCK_PERIOD = 2353.0;
  localparam real DISPLAY_PERIOD = 4000.0;
  localparam real DISPLAY_PHASE = 1021.0;

  localparam int AXI_DATA_WIDTH = 128;
  localparam int AXI_ADDR_WIDTH = 40;
  localparam int AXI_ID_WIDTH = 6;
  localparam int DATA_BYTES = AXI_DATA_WIDTH / 8;

  // RESETS
  // Both resets are held for the same time from 0 and released at the next edge of their own
  // clock. Each is then pulsed alone, for several cycles of the other clock and for one cycle
  // of its own.
  localparam real BOTH_RESET_TIME = 100000.0;
  localparam int CLK_PULSE_CYCLES = 12;
  localparam int DISPLAY_PULSE_CYCLES = 8;
  localparam int SETTLE_CYCLES = 4;  // edges inside a reset before its outputs must be known

  // DISPLAY AND MEMORY
  localparam int FRAME_CYCLES = 400;  // display cycles from one vsync to the next
  localparam int READ_LATENCY = 12;
  localparam int QUEUE_DEPTH = 64;
  localparam int FRAMES_PER_PHASE = 2;
  localparam int PHASE_TIMEOUT_CYCLES = 8000;
  localparam int APB_TIMEOUT = 32;

  // CONFIGURATION
  // A 32x4 identity mesh at spacing 16 over a 32x4 source, so every pixel is its source texel.
  localparam int WIDTH = 32;
  localparam int HEIGHT = 4;
  localparam int SPACING = 16;
  localparam logic [39:0] SRC_BASE = 40'h00_0000_1000;
  localparam int SRC_PITCH = 128;
  localparam logic [39:0] MESH_BASE = 40'h00_0000_8000;
  localparam int MESH_PITCH = 64;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_COMMIT = 12'h00C;
  localparam logic [11:0] REG_COMMIT_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] REG_SRC_BASE_LO = 12'h100;
  localparam logic [11:0] REG_SRC_BASE_HI = 12'h104;
  localparam logic [11:0] REG_SRC_PITCH = 12'h108;
  localparam logic [11:0] REG_SRC_SIZE = 12'h10C;
  localparam logic [11:0] REG_OUT_SIZE = 12'h110;
  localparam logic [11:0] REG_MESH_BASE_LO = 12'h114;
  localparam logic [11:0] REG_MESH_BASE_HI = 12'h118;
  localparam logic [11:0] REG_MESH_PITCH = 12'h11C;
  localparam logic [11:0] REG_MESH_GRID = 12'h120;
  localparam logic [11:0] REG_ERROR_COLOUR = 12'h124;
  localparam logic [31:0] ID_VALUE = 32'h4C44_4301;
  localparam logic [31:0] COMMIT_PENDING = 32'h0000_0001;  // a vsync may apply it before the read
  localparam logic [31:0] COMMIT_APPLIED = 32'h0000_0002;

  // CLOCKS
  logic clk = 1'b0;
  logic display_clk = 1'b0;

  always #(CLOCK_PERIOD / 2.0) clk = ~clk;

  initial begin
    #(DISPLAY_PHASE);
    forever #(DISPLAY_PERIOD / 2.0) display_clk = ~display_clk;
  end

  // DUT PORTS
  logic                      rst_n = 1'b0;
  logic                      display_rst_n = 1'b0;

  logic                      s_apb_psel = 1'b0;
  logic                      s_apb_penable = 1'b0;
  logic                      s_apb_pwrite = 1'b0;
  logic [              11:0] s_apb_paddr = '0;
  logic [              31:0] s_apb_pwdata = '0;
  logic [               3:0] s_apb_pstrb = '0;
  logic [               2:0] s_apb_pprot = '0;
  wire  [              31:0] s_apb_prdata;
  wire                       s_apb_pready;
  wire                       s_apb_pslverr;

  wire  [  AXI_ID_WIDTH-1:0] m_axi_arid;
  wire  [AXI_ADDR_WIDTH-1:0] m_axi_araddr;
  wire  [               7:0] m_axi_arlen;
  wire  [               2:0] m_axi_arsize;
  wire  [               1:0] m_axi_arburst;
  wire  [               3:0] m_axi_arcache;
  wire  [               2:0] m_axi_arprot;
  wire                       m_axi_arvalid;
  logic                      m_axi_arready = 1'b1;
  logic [  AXI_ID_WIDTH-1:0] m_axi_rid = '0;
  logic [AXI_DATA_WIDTH-1:0] m_axi_rdata = '0;
  logic [               1:0] m_axi_rresp = '0;
  logic                      m_axi_rlast = 1'b0;
  logic                      m_axi_rvalid = 1'b0;
  wire                       m_axi_rready;

  logic                      display_vsync = 1'b0;

  wire                       m_axis_video_tvalid;
  logic                      m_axis_video_tready = 1'b0;
  wire  [              23:0] m_axis_video_tdata;
  wire                       m_axis_video_tuser;
  wire                       m_axis_video_tlast;

  wire                       irq;

  atw_ldc_top dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .display_clk        (display_clk),
      .display_rst_n      (display_rst_n),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .display_vsync      (display_vsync),
      .m_axis_video_tvalid(m_axis_video_tvalid),
      .m_axis_video_tready(m_axis_video_tready),
      .m_axis_video_tdata (m_axis_video_tdata),
      .m_axis_video_tuser (m_axis_video_tuser),
      .m_axis_video_tlast (m_axis_video_tlast),
      .irq                (irq)
  );

  int errors = 0;
  string phase = "both resets";

  // CYCLE COUNTS
  int cycle = 0;
  int display_cycle = 0;
  int clk_reset_edges = 0;  // edges since rst_n last fell
  int display_reset_edges = 0;  // edges since display_rst_n last fell
  bit clk_checking = 0;
  bit display_checking = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    clk_reset_edges <= rst_n ? 0 : clk_reset_edges + 1;
    if (!rst_n && clk_reset_edges == SETTLE_CYCLES - 1) clk_checking <= 1;
  end

  always @(posedge display_clk) begin
    display_cycle <= display_cycle + 1;
    display_reset_edges <= display_rst_n ? 0 : display_reset_edges + 1;
    if (!display_rst_n && display_reset_edges == SETTLE_CYCLES - 1) display_checking <= 1;
  end

  // CLK OUTPUTS
  // Outputs are sampled half a cycle after each rising edge, so they have settled and the
  // samples are what the next edge sees.
  logic sample_arvalid;
  logic [AXI_ID_WIDTH-1:0] sample_arid;
  logic [AXI_ADDR_WIDTH-1:0] sample_araddr;
  logic [7:0] sample_arlen;
  logic sample_rready;

  task automatic check_known(input string name, input logic value, input int at_cycle);
    if ($isunknown(value)) begin
      errors++;
      $error("%s, cycle %0d: %s is %b", phase, at_cycle, name, value);
    end
  endtask

  always @(negedge clk) begin
    sample_arvalid = m_axi_arvalid;
    sample_arid    = m_axi_arid;
    sample_araddr  = m_axi_araddr;
    sample_arlen   = m_axi_arlen;
    sample_rready  = m_axi_rready;

    if (clk_checking) begin
      check_known("s_apb_pready", s_apb_pready, cycle);
      check_known("s_apb_pslverr", s_apb_pslverr, cycle);
      check_known("m_axi_arvalid", m_axi_arvalid, cycle);
      check_known("m_axi_rready", m_axi_rready, cycle);
      check_known("irq", irq, cycle);
      if (m_axi_arvalid === 1'b1) begin
        if ($isunknown({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst})) begin
          errors++;
          $error("%s, cycle %0d: AR payload unknown with ARVALID high", phase, cycle);
        end
      end
      // The resets are synchronous, so these are low from the first edge inside rst_n.
      if (!rst_n && clk_reset_edges > 0 &&
          (s_apb_pready !== 1'b0 || m_axi_arvalid !== 1'b0 || m_axi_rready !== 1'b0)) begin
        errors++;
        $error("%s, cycle %0d: PREADY %b, ARVALID %b, RREADY %b in reset", phase, cycle,
               s_apb_pready, m_axi_arvalid, m_axi_rready);
      end
    end
  end

  // DISPLAY OUTPUTS
  logic sample_tvalid;
  logic sample_tuser;
  logic sample_tlast;
  logic [23:0] sample_tdata;

  always @(negedge display_clk) begin
    sample_tvalid = m_axis_video_tvalid;
    sample_tuser  = m_axis_video_tuser;
    sample_tlast  = m_axis_video_tlast;
    sample_tdata  = m_axis_video_tdata;

    if (display_checking) begin
      check_known("m_axis_video_tvalid", m_axis_video_tvalid, display_cycle);
      check_known("m_axis_video_tuser", m_axis_video_tuser, display_cycle);
      check_known("m_axis_video_tlast", m_axis_video_tlast, display_cycle);
      if (m_axis_video_tvalid === 1'b1 && $isunknown(m_axis_video_tdata)) begin
        errors++;
        $error("%s, display cycle %0d: TDATA unknown with TVALID high", phase, display_cycle);
      end
      if (!display_rst_n && m_axis_video_tvalid !== 1'b0) begin
        errors++;
        $error("%s, display cycle %0d: TVALID high in reset", phase, display_cycle);
      end
    end
  end

  // DISPLAY CONTROLLER
  // A vsync every FRAME_CYCLES display cycles, and TREADY low one cycle in five.
  int frame_cycle = 0;

  always @(posedge display_clk) begin
    if (!display_rst_n) begin
      frame_cycle <= 0;
      display_vsync <= 1'b0;
      m_axis_video_tready <= 1'b0;
    end else begin
      frame_cycle <= (frame_cycle == FRAME_CYCLES - 1) ? 0 : frame_cycle + 1;
      display_vsync <= frame_cycle == FRAME_CYCLES - 1;
      m_axis_video_tready <= display_cycle % 5 != 0;
    end
  end

  // SOURCE AND MESH CONTENTS
  // Texel (x, y) holds R = x + 32 y, G its complement and B R xor 0x5A. Mesh point (i, j) maps
  // output pixel (16 i, 16 j) onto texel (16 i, 16 j), with no R or B offset.
  function automatic logic [23:0] texel_rgb(input int x, input int y);
    logic [7:0] red;
    red = 8'(x + WIDTH * y);
    return {red ^ 8'h5A, ~red, red};
  endfunction

  function automatic logic [7:0] memory_byte(input logic [AXI_ADDR_WIDTH-1:0] address);
    longint offset;
    int x, y, i, j, field;
    logic [127:0] point;
    logic [ 23:0] rgb;
    if (address >= MESH_BASE) begin
      offset = address - MESH_BASE;
      j = int'(offset / MESH_PITCH);
      i = int'((offset % MESH_PITCH) / 16);
      point = '0;
      point[23:0] = 24'(SPACING * i * 256);
      point[55:32] = 24'(SPACING * j * 256);
      field = int'(offset % 16);
      return point[8*field+:8];
    end
    offset = address - SRC_BASE;
    y = int'(offset / SRC_PITCH);
    x = int'((offset % SRC_PITCH) / 4);
    rgb = texel_rgb(x, y);
    case (int'(offset % 4))
      0: return rgb[7:0];
      1: return rgb[15:8];
      2: return rgb[23:16];
      default: return 8'hA5;
    endcase
  endfunction

  // MEMORY
  // Bursts are answered in order, READ_LATENCY cycles after their address, one beat a cycle.
  // The memory is reset with rst_n, so no beat of an old burst arrives after it.
  logic [AXI_ADDR_WIDTH-1:0] queue_address[QUEUE_DEPTH];
  logic [AXI_ID_WIDTH-1:0] queue_id[QUEUE_DEPTH];
  logic [7:0] queue_length[QUEUE_DEPTH];
  int queue_ready[QUEUE_DEPTH];
  int queue_head = 0;
  int queue_tail = 0;
  int queue_count = 0;
  int beat = 0;
  int bursts = 0;

  always @(posedge clk) begin
    logic [AXI_ADDR_WIDTH-1:0] address;
    if (!rst_n) begin
      queue_head = 0;
      queue_tail = 0;
      queue_count = 0;
      beat = 0;
      m_axi_rvalid <= 1'b0;
      m_axi_rlast  <= 1'b0;
    end else begin
      if (m_axi_rvalid && sample_rready) begin
        if (beat == queue_length[queue_head]) begin
          beat = 0;
          queue_head = (queue_head + 1) % QUEUE_DEPTH;
          queue_count--;
        end else begin
          beat++;
        end
      end

      if (sample_arvalid === 1'b1 && m_axi_arready) begin
        if (queue_count == QUEUE_DEPTH) begin
          errors++;
          $error("%s, cycle %0d: more than %0d reads outstanding", phase, cycle, QUEUE_DEPTH);
        end else begin
          queue_address[queue_tail] = sample_araddr;
          queue_id[queue_tail] = sample_arid;
          queue_length[queue_tail] = sample_arlen;
          queue_ready[queue_tail] = cycle + READ_LATENCY;
          queue_tail = (queue_tail + 1) % QUEUE_DEPTH;
          queue_count++;
          bursts++;
        end
      end

      if (queue_count > 0 && cycle >= queue_ready[queue_head]) begin
        address = queue_address[queue_head] + AXI_ADDR_WIDTH'(DATA_BYTES * beat);
        for (int lane = 0; lane < DATA_BYTES; lane++) begin
          m_axi_rdata[8*lane+:8] <= memory_byte(address + AXI_ADDR_WIDTH'(lane));
        end
        m_axi_rid <= queue_id[queue_head];
        m_axi_rlast <= beat == queue_length[queue_head];
        m_axi_rvalid <= 1'b1;
      end else begin
        m_axi_rvalid <= 1'b0;
        m_axi_rlast  <= 1'b0;
      end
    end
  end

  // STREAM
  // Every beat is either the first pixel of a frame, with TUSER, or the pixel after the one
  // before it. Frames may be cut short by a reset, and only whole frames are counted.
  int pixel_x = 0;
  int pixel_y = 0;
  bit in_frame = 0;
  int frames_done = 0;
  int beats = 0;

  always @(posedge display_clk) begin
    int x, y;
    if (sample_tvalid === 1'b1 && m_axis_video_tready && display_rst_n) begin
      beats++;
      if (sample_tuser === 1'b1) begin
        x = 0;
        y = 0;
      end else if (!in_frame) begin
        errors++;
        $error("%s, display cycle %0d: a beat without TUSER outside a frame", phase, display_cycle);
        x = -1;
      end else begin
        x = pixel_x + 1;
        y = pixel_y;
        if (x == WIDTH) begin
          x = 0;
          y++;
        end
      end

      if (x >= 0) begin
        if (y >= HEIGHT) begin
          errors++;
          $error("%s, display cycle %0d: beat past the end of the frame", phase, display_cycle);
          in_frame = 0;
        end else begin
          if (sample_tdata !== texel_rgb(x, y) || sample_tlast !== (x == WIDTH - 1)) begin
            errors++;
            $error("%s, display cycle %0d: pixel (%0d, %0d) is %h with TLAST %b, expected %h",
                   phase, display_cycle, x, y, sample_tdata, sample_tlast, texel_rgb(x, y));
          end
          pixel_x  = x;
          pixel_y  = y;
          in_frame = !(x == WIDTH - 1 && y == HEIGHT - 1);
          if (!in_frame) frames_done++;
        end
      end
    end
  end

  // APB
  // The transfer completes at the first rising edge of the access phase with PREADY high, so
  // PREADY and the read data are taken half a cycle before it.
  task automatic apb_access(input logic write, input logic [11:0] address,
                            input logic [31:0] write_data, output logic [31:0] read_data,
                            output logic slverr);
    bit completed = 0;
    @(posedge clk);
    s_apb_psel    <= 1'b1;
    s_apb_pwrite  <= write;
    s_apb_paddr   <= address;
    s_apb_pwdata  <= write_data;
    s_apb_pstrb   <= write ? 4'hF : 4'h0;
    s_apb_penable <= 1'b0;
    @(posedge clk);
    s_apb_penable <= 1'b1;
    for (int waited = 0; waited < APB_TIMEOUT && !completed; waited++) begin
      @(negedge clk);
      completed = s_apb_pready === 1'b1;
      if (!completed) @(posedge clk);
    end
    read_data = s_apb_prdata;
    slverr = s_apb_pslverr;
    @(posedge clk);
    s_apb_psel    <= 1'b0;
    s_apb_penable <= 1'b0;
    if (!completed) begin
      errors++;
      $error("%s: APB access to 0x%03h not completed within %0d cycles", phase, address,
             APB_TIMEOUT);
    end else if (slverr !== 1'b0 || (!write && $isunknown(read_data))) begin
      errors++;
      $error("%s: APB access to 0x%03h gives PSLVERR %b, data %h", phase, address, slverr,
             read_data);
    end
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    logic slverr;
    apb_access(1'b1, address, data, unused, slverr);
  endtask

  task automatic apb_expect(input logic [11:0] address, input logic [31:0] expected);
    logic [31:0] data;
    logic slverr;
    apb_access(1'b0, address, '0, data, slverr);
    if (data !== expected) begin
      errors++;
      $error("%s: register 0x%03h reads %h, expected %h", phase, address, data, expected);
    end
  endtask

  task automatic start_frames();
    logic [31:0] status;
    logic slverr;
    apb_expect(REG_ID, ID_VALUE);
    apb_write(REG_SRC_BASE_LO, SRC_BASE[31:0]);
    apb_write(REG_SRC_BASE_HI, 32'(SRC_BASE[39:32]));
    apb_write(REG_SRC_PITCH, SRC_PITCH);
    apb_write(REG_SRC_SIZE, (HEIGHT << 16) | WIDTH);
    apb_write(REG_OUT_SIZE, (HEIGHT << 16) | WIDTH);
    apb_write(REG_MESH_BASE_LO, MESH_BASE[31:0]);
    apb_write(REG_MESH_BASE_HI, 32'(MESH_BASE[39:32]));
    apb_write(REG_MESH_PITCH, MESH_PITCH);
    apb_write(REG_MESH_GRID, SPACING);
    apb_write(REG_ERROR_COLOUR, 32'h00FF_00FF);
    apb_write(REG_COMMIT, 32'h1);
    apb_access(1'b0, REG_COMMIT_STATUS, '0, status, slverr);
    if (status !== COMMIT_PENDING && status !== COMMIT_APPLIED) begin
      errors++;
      $error("%s: COMMIT_STATUS reads %h after a valid commit", phase, status);
    end
    apb_write(REG_IRQ_ENABLE, 32'hFF);
    apb_write(REG_CTRL, 32'h1);
  endtask

  task automatic wait_frames(input int count);
    int target = frames_done + count;
    int start = cycle;
    while (frames_done < target && cycle - start < PHASE_TIMEOUT_CYCLES) @(posedge clk);
    if (frames_done < target) begin
      errors++;
      $error("%s: %0d of %0d whole frames within %0d cycles", phase,
             count - (target - frames_done), count, PHASE_TIMEOUT_CYCLES);
    end
  endtask

  // SEQUENCE
  // display_rst_n alone keeps the configuration and ENABLE. rst_n alone clears them, and the
  // memory is reset with it, so it comes with reads outstanding.
  task automatic pulse_display_reset(input int cycles);
    phase = $sformatf("display_rst_n alone for %0d", cycles);
    wait (in_frame && pixel_y == 1);
    @(posedge display_clk) display_rst_n <= 1'b0;
    repeat (cycles) @(posedge display_clk);
    display_rst_n <= 1'b1;
    wait_frames(FRAMES_PER_PHASE);
    $display("%s: %0d whole frames and %0d bursts so far", phase, frames_done, bursts);
  endtask

  task automatic pulse_clk_reset(input int cycles);
    phase = $sformatf("rst_n alone for %0d", cycles);
    wait (queue_count > 0);
    @(posedge clk) rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    start_frames();
    wait_frames(FRAMES_PER_PHASE);
    $display("%s: %0d whole frames and %0d bursts so far", phase, frames_done, bursts);
  endtask

  initial begin
    #(BOTH_RESET_TIME);
    fork
      @(posedge clk) rst_n <= 1'b1;
      @(posedge display_clk) display_rst_n <= 1'b1;
    join
    start_frames();
    wait_frames(FRAMES_PER_PHASE);
    $display("%s: %0d whole frames and %0d bursts so far", phase, frames_done, bursts);

    pulse_display_reset(DISPLAY_PULSE_CYCLES);
    pulse_clk_reset(CLK_PULSE_CYCLES);
    pulse_display_reset(1);
    pulse_clk_reset(1);

    if (errors == 0) begin
      $display("PASS gate_reset: %0d clk and %0d display cycles, %0d beats, %0d whole frames",
               cycle, display_cycle, beats, frames_done);
    end else begin
      $display("FAIL gate_reset: %0d errors", errors);
    end
    $finish;
  end

endmodule
