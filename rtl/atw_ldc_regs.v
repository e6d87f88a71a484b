// APB4 registers of the lens corrector with commit, control, logs, counters and interrupts.
`include "atw_ldc_defines.vh"

module atw_ldc_regs #(
    parameter AXI_ADDR_WIDTH = 40
) (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [11:0] s_apb_paddr,    // bits 1:0 are ignored
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 2:0] s_apb_pprot,    // ignored, as the interface allows
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    // Frame sequencer
    input wire       vsync_pulse,
    input wire       set_apply,
    input wire       frame_start,
    input wire [1:0] frame_state,

    // Events
    input wire                      ev_frame_done,
    input wire                      ev_frame_cut,
    input wire                      ev_abort_done,
    input wire                      ev_soft_reset,
    input wire                      ev_read_error,
    input wire                      ev_read_error_mesh,
    input wire [AXI_ADDR_WIDTH-1:0] ev_read_error_address,
    input wire                      ev_fill_issued,
    input wire                      ev_mesh_issued,

    // Control
    output wire ctrl_enable,
    output wire abort_request,
    output wire soft_reset_request,
    output wire set_due,

    // Active configuration
    output wire [      AXI_ADDR_WIDTH-1:0] cfg_src_base,
    output wire [    `ATW_LDC_PITCH_W-1:0] cfg_src_pitch,
    output wire [    `ATW_LDC_COORD_W-1:0] cfg_src_width,
    output wire [    `ATW_LDC_COORD_W-1:0] cfg_src_height,
    output wire [    `ATW_LDC_COORD_W-1:0] cfg_out_width,
    output wire [    `ATW_LDC_COORD_W-1:0] cfg_out_height,
    output wire [      AXI_ADDR_WIDTH-1:0] cfg_mesh_base,
    output wire [    `ATW_LDC_PITCH_W-1:0] cfg_mesh_pitch,
    output wire [`ATW_LDC_GRID_LOG2_W-1:0] cfg_grid_log2,
    output wire [      `ATW_LDC_RGB_W-1:0] cfg_error_colour,

    output wire irq
);

  localparam WORD_W = 32;
  localparam ADDR_W = AXI_ADDR_WIDTH;
  localparam ADDR_PAD_W = 64 - ADDR_W;
  localparam IRQ_W = `ATW_LDC_IRQ_SOURCES;
  localparam COUNTERS = `ATW_LDC_COUNTERS;
  localparam STEP_W = 7;
  localparam RULE_W = 8;

  // CTRL, COMMIT AND LOG CLEAR FIELDS
  localparam CTRL_ENABLE = 0;
  localparam CTRL_ABORT = 1;
  localparam CTRL_SOFT_RESET = 2;
  localparam COMMIT_GO = 0;
  localparam LOG_CLEAR_READ = 0;
  localparam LOG_CLEAR_MESH = 1;

  localparam [1:0] RESULT_NONE = 2'd0;
  localparam [1:0] RESULT_PENDING = 2'd1;
  localparam [1:0] RESULT_APPLIED = 2'd2;
  localparam [1:0] RESULT_REJECTED = 2'd3;

  localparam [STEP_W-1:0] STEP_EVENT = 7'd1;
  localparam [STEP_W-1:0] STEP_BURST = 7'd64;  // bytes of one burst

  integer counter;

  // APB PHASES
  wire setup = s_apb_psel && !s_apb_penable;
  wire access_done = s_apb_psel && s_apb_penable && s_apb_pready;
  wire [11:0] register_address = {s_apb_paddr[11:2], 2'b00};

  wire [WORD_W-1:0] strobe_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  wire [WORD_W-1:0] write_bits = s_apb_pwdata & strobe_mask;

  // EVENTS
  wire line_error = ev_read_error && !ev_read_error_mesh;
  wire mesh_error = ev_read_error && ev_read_error_mesh;
  wire frame_end = ev_frame_done || ev_frame_cut;

  // CONFIGURATION SETS
  wire config_hit;
  wire [WORD_W-1:0] config_read_data;
  wire config_write;
  wire validate_start;
  wire validate_done;
  wire validate_pass;
  wire [RULE_W-1:0] validate_rule;
  wire commit_accept;
  wire set_pending;

  atw_ldc_regs_config #(
      .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH)
  ) u_config (
      .clk             (clk),
      .rst_n           (rst_n),
      .address         (register_address),
      .write_enable    (config_write),
      .write_data      (s_apb_pwdata),
      .write_strobe    (s_apb_pstrb),
      .config_hit      (config_hit),
      .read_data       (config_read_data),
      .validate_start  (validate_start),
      .validate_done   (validate_done),
      .validate_pass   (validate_pass),
      .validate_rule   (validate_rule),
      .commit_accept   (commit_accept),
      .vsync_pulse     (vsync_pulse),
      .set_apply       (set_apply),
      .set_pending     (set_pending),
      .set_due         (set_due),
      .cfg_src_base    (cfg_src_base),
      .cfg_src_pitch   (cfg_src_pitch),
      .cfg_src_width   (cfg_src_width),
      .cfg_src_height  (cfg_src_height),
      .cfg_out_width   (cfg_out_width),
      .cfg_out_height  (cfg_out_height),
      .cfg_mesh_base   (cfg_mesh_base),
      .cfg_mesh_pitch  (cfg_mesh_pitch),
      .cfg_grid_log2   (cfg_grid_log2),
      .cfg_error_colour(cfg_error_colour)
  );

  // STATE
  reg enable_reg;
  reg abort_running_reg;
  reg soft_running_reg;
  reg abort_request_reg;
  reg soft_request_reg;
  reg abort_done_reg;
  reg [1:0] result_reg;
  reg [RULE_W-1:0] rule_reg;
  reg newest_due_reg;  // the newest commit has left pending for due
  reg last_valid_reg;
  reg last_late_reg;
  reg last_read_error_reg;
  reg last_mesh_error_reg;
  reg frame_read_error_reg;
  reg frame_mesh_error_reg;
  reg read_log_valid_reg;
  reg [ADDR_W-1:0] read_log_address_reg;
  reg mesh_log_valid_reg;
  reg [ADDR_W-1:0] mesh_log_address_reg;
  reg [WORD_W-1:0] counter_reg[0:COUNTERS-1];
  reg [IRQ_W-1:0] irq_raw_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg irq_reg;
  reg commit_busy_reg;

  wire [63:0] read_log_address;
  wire [63:0] mesh_log_address;

  generate
    if (ADDR_PAD_W > 0) begin : gen_pad
      assign read_log_address = {{ADDR_PAD_W{1'b0}}, read_log_address_reg};
      assign mesh_log_address = {{ADDR_PAD_W{1'b0}}, mesh_log_address_reg};
    end else begin : gen_full
      assign read_log_address = read_log_address_reg;
      assign mesh_log_address = mesh_log_address_reg;
    end
  endgenerate

  // REGISTER DECODE
  reg mapped;
  reg readable;
  reg writable;
  reg [WORD_W-1:0] read_value;

  always @(*) begin
    mapped     = 1'b1;
    readable   = 1'b1;
    writable   = 1'b0;
    read_value = {WORD_W{1'b0}};
    case (register_address)
      `ATW_LDC_REG_ID: read_value = `ATW_LDC_ID_VALUE;
      `ATW_LDC_REG_CTRL: begin
        writable = 1'b1;
        read_value[CTRL_ENABLE] = enable_reg;
        read_value[CTRL_ABORT] = abort_running_reg;
        read_value[CTRL_SOFT_RESET] = soft_running_reg;
      end
      `ATW_LDC_REG_STATUS: read_value = {27'd0, set_pending, set_due, abort_done_reg, frame_state};
      `ATW_LDC_REG_COMMIT, `ATW_LDC_REG_ERROR_LOG_CLEAR, `ATW_LDC_REG_COUNTER_CLEAR: begin
        readable = 1'b0;
        writable = 1'b1;
      end
      `ATW_LDC_REG_COMMIT_STATUS: read_value = {16'd0, rule_reg, 6'd0, result_reg};
      `ATW_LDC_REG_LAST_FRAME: begin
        read_value = {
          last_valid_reg, 28'd0, last_mesh_error_reg, last_read_error_reg, last_late_reg
        };
      end
      `ATW_LDC_REG_IRQ_RAW: begin
        writable   = 1'b1;
        read_value = {{(WORD_W - IRQ_W) {1'b0}}, irq_raw_reg};
      end
      `ATW_LDC_REG_IRQ_ENABLE: begin
        writable   = 1'b1;
        read_value = {{(WORD_W - IRQ_W) {1'b0}}, irq_enable_reg};
      end
      `ATW_LDC_REG_IRQ_STATUS:
      read_value = {{(WORD_W - IRQ_W) {1'b0}}, irq_raw_reg & irq_enable_reg};
      `ATW_LDC_REG_READ_ERROR_ADDR_LO: read_value = read_log_address[31:0];
      `ATW_LDC_REG_READ_ERROR_ADDR_HI: read_value = read_log_address[63:32];
      `ATW_LDC_REG_READ_ERROR_INFO: read_value = {read_log_valid_reg, 31'd0};
      `ATW_LDC_REG_MESH_ERROR_ADDR_LO: read_value = mesh_log_address[31:0];
      `ATW_LDC_REG_MESH_ERROR_ADDR_HI: read_value = mesh_log_address[63:32];
      `ATW_LDC_REG_MESH_ERROR_INFO: read_value = {mesh_log_valid_reg, 31'd0};
      `ATW_LDC_REG_COUNTER_BASE + 12'h000: read_value = counter_reg[0];
      `ATW_LDC_REG_COUNTER_BASE + 12'h004: read_value = counter_reg[1];
      `ATW_LDC_REG_COUNTER_BASE + 12'h008: read_value = counter_reg[2];
      `ATW_LDC_REG_COUNTER_BASE + 12'h00C: read_value = counter_reg[3];
      `ATW_LDC_REG_COUNTER_BASE + 12'h010: read_value = counter_reg[4];
      `ATW_LDC_REG_COUNTER_BASE + 12'h014: read_value = counter_reg[5];
      default: begin
        mapped     = config_hit;
        writable   = config_hit;
        read_value = config_read_data;
      end
    endcase
  end

  wire access_error = !mapped || (s_apb_pwrite ? !writable : !readable);

  // APB RESPONSE
  // Every access but a commit is answered in its first access cycle from flops loaded in
  // the setup phase. PSLVERR and PRDATA are zero outside that cycle.
  reg pready_reg;
  reg pready_next;
  reg pslverr_reg;
  reg [WORD_W-1:0] prdata_reg;

  wire commit_setup = setup && s_apb_pwrite && (register_address == `ATW_LDC_REG_COMMIT) &&
      write_bits[COMMIT_GO];
  wire write_done = access_done && s_apb_pwrite && !access_error;
  wire commit_done = access_done && commit_busy_reg;
  wire commit_reject = commit_done && !validate_pass;

  assign validate_start = commit_setup;
  assign commit_accept  = commit_done && validate_pass;
  assign config_write   = write_done && config_hit;

  wire log_clear_setup = s_apb_pwrite && !access_error &&
      (register_address == `ATW_LDC_REG_ERROR_LOG_CLEAR);
  wire ctrl_write = write_done && (register_address == `ATW_LDC_REG_CTRL);
  wire irq_raw_write = write_done && (register_address == `ATW_LDC_REG_IRQ_RAW);
  wire irq_enable_write = write_done && (register_address == `ATW_LDC_REG_IRQ_ENABLE);

  always @(*) begin
    pready_next = 1'b0;
    if (setup && !commit_setup) begin
      pready_next = 1'b1;
    end
    if (validate_done) begin
      pready_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pready_reg      <= 1'b0;
      pslverr_reg     <= 1'b0;
      prdata_reg      <= {WORD_W{1'b0}};
      commit_busy_reg <= 1'b0;
    end else begin
      pready_reg  <= pready_next;
      pslverr_reg <= setup && access_error;
      prdata_reg  <= {WORD_W{1'b0}};
      if (setup && !s_apb_pwrite && !access_error) begin
        prdata_reg <= read_value;
      end
      if (commit_setup) begin
        commit_busy_reg <= 1'b1;
      end else if (access_done) begin
        commit_busy_reg <= 1'b0;
      end
    end
  end

  // Gated by the reset itself, so no access completes in the first cycle of a reset.
  assign s_apb_pready  = pready_reg && rst_n;
  assign s_apb_pslverr = pslverr_reg;
  assign s_apb_prdata  = prdata_reg;

  // CONTROL
  // An abort or soft reset starts only while neither runs. Written together, the soft
  // reset starts and the abort is dropped. A read shows the state of its setup cycle, so a
  // write is judged by that cycle too, and one that completes in the cycle a sequence ends is
  // ignored.
  reg  sequence_at_setup_reg;
  wire sequence_running = abort_running_reg || soft_running_reg;
  wire sequence_blocks = sequence_running || sequence_at_setup_reg;
  wire start_soft_reset = ctrl_write && write_bits[CTRL_SOFT_RESET] && !sequence_blocks;
  wire start_abort = ctrl_write && write_bits[CTRL_ABORT] && !sequence_blocks && !start_soft_reset;

  always @(posedge clk) begin
    if (!rst_n) begin
      sequence_at_setup_reg <= 1'b0;
    end else if (setup) begin
      sequence_at_setup_reg <= sequence_running;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg        <= 1'b0;
      abort_running_reg <= 1'b0;
      soft_running_reg  <= 1'b0;
      abort_request_reg <= 1'b0;
      soft_request_reg  <= 1'b0;
      abort_done_reg    <= 1'b0;
    end else begin
      abort_request_reg <= start_abort;
      soft_request_reg  <= start_soft_reset;

      if (ctrl_write && s_apb_pstrb[0]) begin
        enable_reg <= s_apb_pwdata[CTRL_ENABLE];
      end
      if (ev_abort_done || ev_soft_reset) begin
        enable_reg <= 1'b0;
      end

      if (start_abort) begin
        abort_running_reg <= 1'b1;
      end else if (ev_abort_done) begin
        abort_running_reg <= 1'b0;
      end

      if (start_soft_reset) begin
        soft_running_reg <= 1'b1;
      end else if (ev_soft_reset) begin
        soft_running_reg <= 1'b0;
      end

      if (ctrl_write && write_bits[CTRL_ENABLE]) begin
        abort_done_reg <= 1'b0;
      end
      if (ev_abort_done) begin
        abort_done_reg <= 1'b1;
      end
    end
  end

  assign ctrl_enable        = enable_reg;
  assign abort_request      = abort_request_reg;
  assign soft_reset_request = soft_request_reg;

  // COMMIT STATUS
  // The result follows the newest commit. Its set reports applied only once it has passed
  // through due, so applying an older due set leaves it pending.
  wire newest_pending = (result_reg == RESULT_PENDING) && !newest_due_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      result_reg     <= RESULT_NONE;
      rule_reg       <= {RULE_W{1'b0}};
      newest_due_reg <= 1'b0;
    end else begin
      if (commit_accept) begin
        result_reg     <= RESULT_PENDING;
        rule_reg       <= {RULE_W{1'b0}};
        newest_due_reg <= 1'b0;
      end else if (commit_reject) begin
        result_reg     <= RESULT_REJECTED;
        rule_reg       <= validate_rule;
        newest_due_reg <= 1'b0;
      end else if (newest_pending && vsync_pulse) begin
        newest_due_reg <= 1'b1;
      end else if (newest_due_reg && set_apply) begin
        result_reg     <= RESULT_APPLIED;
        newest_due_reg <= 1'b0;
      end
    end
  end

  // LAST FRAME
  // Errors are gathered from frame_start and written with the frame's end.
  always @(posedge clk) begin
    if (!rst_n) begin
      last_valid_reg       <= 1'b0;
      last_late_reg        <= 1'b0;
      last_read_error_reg  <= 1'b0;
      last_mesh_error_reg  <= 1'b0;
      frame_read_error_reg <= 1'b0;
      frame_mesh_error_reg <= 1'b0;
    end else if (ev_soft_reset) begin
      last_valid_reg       <= 1'b0;
      last_late_reg        <= 1'b0;
      last_read_error_reg  <= 1'b0;
      last_mesh_error_reg  <= 1'b0;
      frame_read_error_reg <= 1'b0;
      frame_mesh_error_reg <= 1'b0;
    end else begin
      if (frame_end) begin
        frame_read_error_reg <= 1'b0;
        frame_mesh_error_reg <= 1'b0;
      end else if (frame_start) begin
        frame_read_error_reg <= line_error;
        frame_mesh_error_reg <= mesh_error;
      end else begin
        frame_read_error_reg <= frame_read_error_reg || line_error;
        frame_mesh_error_reg <= frame_mesh_error_reg || mesh_error;
      end

      if (frame_end) begin
        last_valid_reg      <= 1'b1;
        last_late_reg       <= ev_frame_cut;
        last_read_error_reg <= frame_read_error_reg || line_error;
        last_mesh_error_reg <= frame_mesh_error_reg || mesh_error;
      end
    end
  end

  // ERROR LOGS
  // A log keeps its first failure, and a failure in the cycle of a clear is kept. The clear bits
  // of an ERROR_LOG_CLEAR write are decoded in its setup cycle, as those of COUNTER_CLEAR are, so
  // that the address decode stays off the log registers' inputs.
  reg read_log_clear_bit_reg;
  reg mesh_log_clear_bit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_log_clear_bit_reg <= 1'b0;
      mesh_log_clear_bit_reg <= 1'b0;
    end else if (setup) begin
      read_log_clear_bit_reg <= log_clear_setup && write_bits[LOG_CLEAR_READ];
      mesh_log_clear_bit_reg <= log_clear_setup && write_bits[LOG_CLEAR_MESH];
    end
  end

  wire read_log_clear = ev_soft_reset || (access_done && read_log_clear_bit_reg);
  wire mesh_log_clear = ev_soft_reset || (access_done && mesh_log_clear_bit_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      read_log_valid_reg   <= 1'b0;
      read_log_address_reg <= {ADDR_W{1'b0}};
      mesh_log_valid_reg   <= 1'b0;
      mesh_log_address_reg <= {ADDR_W{1'b0}};
    end else begin
      if (read_log_clear) begin
        read_log_valid_reg   <= 1'b0;
        read_log_address_reg <= {ADDR_W{1'b0}};
      end
      if (line_error && (!read_log_valid_reg || read_log_clear)) begin
        read_log_valid_reg   <= 1'b1;
        read_log_address_reg <= ev_read_error_address;
      end

      if (mesh_log_clear) begin
        mesh_log_valid_reg   <= 1'b0;
        mesh_log_address_reg <= {ADDR_W{1'b0}};
      end
      if (mesh_error && (!mesh_log_valid_reg || mesh_log_clear)) begin
        mesh_log_valid_reg   <= 1'b1;
        mesh_log_address_reg <= ev_read_error_address;
      end
    end
  end

  // COUNTERS
  // Saturating at all ones. An event in the cycle of a clear restarts the count from it.
  // Events are counted one cycle late, from a register, to keep their decode off the adder.
  // A clear therefore drops the event registered in the cycle before it.
  reg [COUNTERS-1:0] counter_event;
  reg [COUNTERS-1:0] counter_event_reg;
  reg [STEP_W-1:0] counter_step[0:COUNTERS-1];
  reg [WORD_W:0] counter_sum[0:COUNTERS-1];
  reg [COUNTERS-1:0] counter_clear;

  always @(*) begin
    counter_event = {COUNTERS{1'b0}};
    counter_event[`ATW_LDC_COUNTER_FRAMES_DONE] = ev_frame_done;
    counter_event[`ATW_LDC_COUNTER_FRAMES_LATE] = ev_frame_cut;
    counter_event[`ATW_LDC_COUNTER_READ_ERRORS] = line_error;
    counter_event[`ATW_LDC_COUNTER_MESH_ERRORS] = mesh_error;
    counter_event[`ATW_LDC_COUNTER_SOURCE_BYTES] = ev_fill_issued;
    counter_event[`ATW_LDC_COUNTER_MESH_BYTES] = ev_mesh_issued;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      counter_event_reg <= {COUNTERS{1'b0}};
    end else begin
      counter_event_reg <= counter_event;
    end
  end

  // The clear bits of a COUNTER_CLEAR write are decoded in its setup cycle, when the address
  // and data are already stable, so that the address decode stays off the counters' inputs.
  reg [COUNTERS-1:0] clear_bits_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_bits_reg <= {COUNTERS{1'b0}};
    end else if (setup) begin
      clear_bits_reg <= {COUNTERS{s_apb_pwrite && !access_error &&
          (register_address == `ATW_LDC_REG_COUNTER_CLEAR)}} & write_bits[COUNTERS-1:0];
    end
  end

  always @(*) begin
    counter_step[`ATW_LDC_COUNTER_FRAMES_DONE] =
        counter_event_reg[`ATW_LDC_COUNTER_FRAMES_DONE] ? STEP_EVENT : {STEP_W{1'b0}};
    counter_step[`ATW_LDC_COUNTER_FRAMES_LATE] =
        counter_event_reg[`ATW_LDC_COUNTER_FRAMES_LATE] ? STEP_EVENT : {STEP_W{1'b0}};
    counter_step[`ATW_LDC_COUNTER_READ_ERRORS] =
        counter_event_reg[`ATW_LDC_COUNTER_READ_ERRORS] ? STEP_EVENT : {STEP_W{1'b0}};
    counter_step[`ATW_LDC_COUNTER_MESH_ERRORS] =
        counter_event_reg[`ATW_LDC_COUNTER_MESH_ERRORS] ? STEP_EVENT : {STEP_W{1'b0}};
    counter_step[`ATW_LDC_COUNTER_SOURCE_BYTES] =
        counter_event_reg[`ATW_LDC_COUNTER_SOURCE_BYTES] ? STEP_BURST : {STEP_W{1'b0}};
    counter_step[`ATW_LDC_COUNTER_MESH_BYTES] =
        counter_event_reg[`ATW_LDC_COUNTER_MESH_BYTES] ? STEP_BURST : {STEP_W{1'b0}};
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
      counter_clear[counter] = ev_soft_reset || (access_done && clear_bits_reg[counter]);
      counter_sum[counter] = {1'b0, counter_reg[counter]} +
          {{(WORD_W + 1 - STEP_W) {1'b0}}, counter_step[counter]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
        counter_reg[counter] <= {WORD_W{1'b0}};
      end
    end else begin
      for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
        if (counter_clear[counter]) begin
          counter_reg[counter] <= {WORD_W{1'b0}};
        end else if (counter_sum[counter][WORD_W]) begin
          counter_reg[counter] <= {WORD_W{1'b1}};
        end else begin
          counter_reg[counter] <= counter_sum[counter][WORD_W-1:0];
        end
      end
    end
  end

  // INTERRUPTS
  // A source sets its raw bit in the cycle of a clear too, which is also how SOFT_RESET_DONE
  // survives the soft reset's own clear.
  reg [IRQ_W-1:0] irq_set;
  reg [IRQ_W-1:0] irq_clear;
  reg [IRQ_W-1:0] irq_raw_next;
  reg [IRQ_W-1:0] irq_enable_next;

  always @(*) begin
    irq_set = {IRQ_W{1'b0}};
    irq_set[`ATW_LDC_IRQ_FRAME_DONE] = ev_frame_done;
    irq_set[`ATW_LDC_IRQ_COMMIT_APPLIED] = set_apply;
    irq_set[`ATW_LDC_IRQ_COMMIT_REJECTED] = commit_reject;
    irq_set[`ATW_LDC_IRQ_ABORT_DONE] = ev_abort_done;
    irq_set[`ATW_LDC_IRQ_SOFT_RESET_DONE] = ev_soft_reset;
    irq_set[`ATW_LDC_IRQ_LATE_FRAME] = ev_frame_cut;
    irq_set[`ATW_LDC_IRQ_READ_ERROR] = line_error;
    irq_set[`ATW_LDC_IRQ_MESH_ERROR] = mesh_error;

    irq_clear = irq_raw_write ? write_bits[IRQ_W-1:0] : {IRQ_W{1'b0}};
    if (ev_soft_reset) begin
      irq_clear = {IRQ_W{1'b1}};
    end
    irq_raw_next = (irq_raw_reg & ~irq_clear) | irq_set;

    irq_enable_next = irq_enable_reg;
    if (irq_enable_write) begin
      irq_enable_next = (irq_enable_reg & ~strobe_mask[IRQ_W-1:0]) | write_bits[IRQ_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_raw_reg    <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_raw_reg    <= irq_raw_next;
      irq_enable_reg <= irq_enable_next;
      irq_reg        <= |(irq_raw_next & irq_enable_next);
    end
  end

  assign irq = irq_reg;

endmodule
