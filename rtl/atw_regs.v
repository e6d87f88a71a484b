// APB4 register block with commit, drain sequencing, logs, counters and interrupts.
`include "atw_defines.vh"

module atw_regs #(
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

    input wire display_vsync,

    // Active configuration
    output wire [                11:0] cfg_out_width,
    output wire [                11:0] cfg_out_height,
    output wire [                11:0] cfg_active_start,
    output wire [                 5:0] cfg_band_lead,
    output wire [                31:0] cfg_stale_limit,
    output wire [ 2*`ATW_MATRIX_W-1:0] cfg_a,
    output wire [ 2*`ATW_MATRIX_W-1:0] cfg_b,
    output wire [2*AXI_ADDR_WIDTH-1:0] cfg_src_base,
    output wire [  2*`ATW_COORD_W-1:0] cfg_src_width,
    output wire [  2*`ATW_COORD_W-1:0] cfg_src_height,
    output wire [  2*`ATW_PITCH_W-1:0] cfg_src_pitch,
    output wire [2*AXI_ADDR_WIDTH-1:0] cfg_plane_base,
    output wire [2*AXI_ADDR_WIDTH-1:0] cfg_out_base,
    output wire [  2*`ATW_PITCH_W-1:0] cfg_out_pitch,

    // Control
    output wire ctrl_enable,
    output wire drain_request,
    output wire engine_rst_n,
    output wire set_due,
    input  wire pipeline_idle,
    input  wire frame_armed,
    input  wire reads_idle,
    input  wire writes_idle,

    // Events
    input wire                      band_done_valid,
    input wire [   `ATW_BAND_W-1:0] band_done_band,
    input wire [               3:0] band_done_status,
    input wire                      ev_band_latched,
    input wire [              31:0] ev_latched_timestamp,
    input wire                      ev_stale,
    input wire                      ev_overrun,
    input wire [   `ATW_BAND_W-1:0] ev_bands_dropped,
    input wire                      ev_pose_accepted,
    input wire                      ev_pose_dropped,
    input wire                      ev_read_error,
    input wire [AXI_ADDR_WIDTH-1:0] ev_read_error_addr,
    input wire [   `ATW_BAND_W-1:0] ev_read_error_band,
    input wire                      ev_write_error,
    input wire [AXI_ADDR_WIDTH-1:0] ev_write_error_addr,
    input wire [   `ATW_BAND_W-1:0] ev_write_error_band,

    output wire irq
);

  localparam WORD_W = 32;
  localparam ADDR_W = AXI_ADDR_WIDTH;
  localparam ADDR_PAD_W = 64 - ADDR_W;
  localparam BAND_W = `ATW_BAND_W;
  localparam IRQ_W = `ATW_IRQ_SOURCES;
  localparam COUNTERS = 8;
  localparam RULE_W = 8;

  // IRQ SOURCES
  localparam IRQ_BAND_DONE = 0;
  localparam IRQ_COMMIT_APPLIED = 1;
  localparam IRQ_COMMIT_REJECTED = 2;
  localparam IRQ_ABORT_DONE = 3;
  localparam IRQ_SOFT_RESET_DONE = 4;
  localparam IRQ_STALE = 5;
  localparam IRQ_LATE = 6;
  localparam IRQ_OVERRUN = 7;
  localparam IRQ_READ_ERROR = 8;
  localparam IRQ_WRITE_ERROR = 9;
  localparam IRQ_POSE_ERROR = 10;

  // COUNTER INDICES
  localparam COUNT_BANDS_DONE = 0;
  localparam COUNT_BANDS_STALE = 1;
  localparam COUNT_BANDS_LATE = 2;
  localparam COUNT_BANDS_DROPPED = 3;
  localparam COUNT_READ_ERRORS = 4;
  localparam COUNT_WRITE_ERRORS = 5;
  localparam COUNT_POSES_ACCEPTED = 6;
  localparam COUNT_POSES_DROPPED = 7;

  // CTRL AND STATUS FIELDS
  localparam CTRL_ENABLE = 0;
  localparam CTRL_ABORT = 1;
  localparam CTRL_SOFT_RESET = 2;
  localparam LOG_CLEAR_READ = 0;
  localparam LOG_CLEAR_WRITE = 1;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_RUNNING = 2'd1;
  localparam [1:0] STATE_ABORTING = 2'd2;
  localparam [1:0] STATE_SOFT_RESET = 2'd3;

  localparam [1:0] RESULT_NONE = 2'd0;
  localparam [1:0] RESULT_PENDING = 2'd1;
  localparam [1:0] RESULT_APPLIED = 2'd2;
  localparam [1:0] RESULT_REJECTED = 2'd3;

  // DRAIN SEQUENCE
  localparam [1:0] SEQ_IDLE = 2'd0;
  localparam [1:0] SEQ_DRAIN = 2'd1;
  localparam [1:0] SEQ_FLUSH = 2'd2;
  localparam [1:0] DRAIN_MIN_COUNT = 2'd3;  // four cycles before the idle inputs count
  localparam [1:0] FLUSH_LAST_COUNT = 2'd1;

  integer counter;

  // APB PHASES
  wire setup = s_apb_psel && !s_apb_penable;
  wire access_done = s_apb_psel && s_apb_penable && s_apb_pready;
  wire [11:0] register_address = {s_apb_paddr[11:2], 2'b00};

  wire [WORD_W-1:0] strobe_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  wire [WORD_W-1:0] write_bits = s_apb_pwdata & strobe_mask;

  // CONFIGURATION SETS
  wire config_hit;
  wire [WORD_W-1:0] config_read_data;
  wire validate_start;
  wire validate_done;
  wire validate_pass;
  wire [RULE_W-1:0] validate_rule;
  wire validate_eye;
  wire commit_accept;
  wire set_pending;
  wire set_applied;
  wire config_write;

  atw_regs_config #(
      .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH)
  ) u_config (
      .clk             (clk),
      .rst_n           (rst_n),
      .address         (s_apb_paddr[11:2]),
      .write_enable    (config_write),
      .write_data      (s_apb_pwdata),
      .write_strobe    (s_apb_pstrb),
      .config_hit      (config_hit),
      .read_data       (config_read_data),
      .validate_start  (validate_start),
      .validate_done   (validate_done),
      .validate_pass   (validate_pass),
      .validate_rule   (validate_rule),
      .validate_eye    (validate_eye),
      .commit_accept   (commit_accept),
      .display_vsync   (display_vsync),
      .pipeline_idle   (pipeline_idle),
      .set_pending     (set_pending),
      .set_due         (set_due),
      .set_applied     (set_applied),
      .cfg_out_width   (cfg_out_width),
      .cfg_out_height  (cfg_out_height),
      .cfg_active_start(cfg_active_start),
      .cfg_band_lead   (cfg_band_lead),
      .cfg_stale_limit (cfg_stale_limit),
      .cfg_a           (cfg_a),
      .cfg_b           (cfg_b),
      .cfg_src_base    (cfg_src_base),
      .cfg_src_width   (cfg_src_width),
      .cfg_src_height  (cfg_src_height),
      .cfg_src_pitch   (cfg_src_pitch),
      .cfg_plane_base  (cfg_plane_base),
      .cfg_out_base    (cfg_out_base),
      .cfg_out_pitch   (cfg_out_pitch)
  );

  // CONTROL AND STATUS STATE
  reg enable_reg;
  reg abort_done_reg;
  reg [1:0] seq_state_reg;
  reg [1:0] seq_state_next;
  reg [1:0] seq_count_reg;
  reg [1:0] seq_count_next;
  reg seq_soft_reg;
  reg seq_soft_next;
  reg drain_request_reg;
  reg flush_reg;
  reg [1:0] result_reg;
  reg [RULE_W-1:0] rule_reg;
  reg rule_eye_reg;
  reg last_band_valid_reg;
  reg [BAND_W-1:0] last_band_reg;
  reg [3:0] last_band_status_reg;
  reg [WORD_W-1:0] last_timestamp_reg;
  reg [IRQ_W-1:0] irq_raw_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg irq_reg;
  reg read_log_valid_reg;
  reg [ADDR_W-1:0] read_log_addr_reg;
  reg [BAND_W-1:0] read_log_band_reg;
  reg write_log_valid_reg;
  reg [ADDR_W-1:0] write_log_addr_reg;
  reg [BAND_W-1:0] write_log_band_reg;
  reg [WORD_W-1:0] counter_reg[0:COUNTERS-1];
  reg commit_busy_reg;

  wire seq_running = (seq_state_reg != SEQ_IDLE);
  wire seq_finish = (seq_state_reg == SEQ_FLUSH) && (seq_count_reg == FLUSH_LAST_COUNT);
  wire abort_finish = seq_finish && !seq_soft_reg;
  wire soft_finish = seq_finish && seq_soft_reg;

  wire [1:0] state = seq_running ? (seq_soft_reg ? STATE_SOFT_RESET : STATE_ABORTING) :
      ((frame_armed || !pipeline_idle) ? STATE_RUNNING : STATE_IDLE);

  // REGISTER DECODE
  reg mapped;
  reg readable;
  reg writable;
  reg [WORD_W-1:0] read_value;
  wire [63:0] read_log_addr;
  wire [63:0] write_log_addr;

  generate
    if (ADDR_PAD_W > 0) begin : gen_pad
      assign read_log_addr  = {{ADDR_PAD_W{1'b0}}, read_log_addr_reg};
      assign write_log_addr = {{ADDR_PAD_W{1'b0}}, write_log_addr_reg};
    end else begin : gen_full
      assign read_log_addr  = read_log_addr_reg;
      assign write_log_addr = write_log_addr_reg;
    end
  endgenerate

  always @(*) begin
    mapped     = 1'b1;
    readable   = 1'b1;
    writable   = 1'b0;
    read_value = {WORD_W{1'b0}};
    case (register_address)
      `ATW_REG_ID: read_value = `ATW_ID_VALUE;
      `ATW_REG_CTRL: begin
        writable = 1'b1;
        read_value[CTRL_ENABLE] = enable_reg;
        read_value[CTRL_ABORT] = seq_running && !seq_soft_reg;
        read_value[CTRL_SOFT_RESET] = seq_running && seq_soft_reg;
      end
      `ATW_REG_STATUS: read_value = {27'd0, set_due, frame_armed, abort_done_reg, state};
      `ATW_REG_COMMIT: begin
        readable = 1'b0;
        writable = 1'b1;
      end
      `ATW_REG_COMMIT_STATUS: read_value = {15'd0, rule_eye_reg, rule_reg, 6'd0, result_reg};
      `ATW_REG_LAST_BAND: begin
        read_value = {last_band_valid_reg, 19'd0, last_band_status_reg, 2'd0, last_band_reg};
      end
      `ATW_REG_LAST_TIMESTAMP: read_value = last_timestamp_reg;
      `ATW_REG_IRQ_RAW: begin
        writable   = 1'b1;
        read_value = {21'd0, irq_raw_reg};
      end
      `ATW_REG_IRQ_ENABLE: begin
        writable   = 1'b1;
        read_value = {21'd0, irq_enable_reg};
      end
      `ATW_REG_IRQ_STATUS: read_value = {21'd0, irq_raw_reg & irq_enable_reg};
      `ATW_REG_READ_ERROR_ADDR_LO: read_value = read_log_addr[31:0];
      `ATW_REG_READ_ERROR_ADDR_HI: read_value = read_log_addr[63:32];
      `ATW_REG_READ_ERROR_INFO: read_value = {read_log_valid_reg, 25'd0, read_log_band_reg};
      `ATW_REG_WRITE_ERROR_ADDR_LO: read_value = write_log_addr[31:0];
      `ATW_REG_WRITE_ERROR_ADDR_HI: read_value = write_log_addr[63:32];
      `ATW_REG_WRITE_ERROR_INFO: read_value = {write_log_valid_reg, 25'd0, write_log_band_reg};
      `ATW_REG_ERROR_LOG_CLEAR, `ATW_REG_COUNTER_CLEAR: begin
        readable = 1'b0;
        writable = 1'b1;
      end
      `ATW_REG_COUNTER_BASE + 12'h000: read_value = counter_reg[0];
      `ATW_REG_COUNTER_BASE + 12'h004: read_value = counter_reg[1];
      `ATW_REG_COUNTER_BASE + 12'h008: read_value = counter_reg[2];
      `ATW_REG_COUNTER_BASE + 12'h00C: read_value = counter_reg[3];
      `ATW_REG_COUNTER_BASE + 12'h010: read_value = counter_reg[4];
      `ATW_REG_COUNTER_BASE + 12'h014: read_value = counter_reg[5];
      `ATW_REG_COUNTER_BASE + 12'h018: read_value = counter_reg[6];
      `ATW_REG_COUNTER_BASE + 12'h01C: read_value = counter_reg[7];
      default: begin
        mapped     = config_hit;
        writable   = config_hit;
        read_value = config_read_data;
      end
    endcase
  end

  wire access_error = !mapped || (s_apb_pwrite ? !writable : !readable);

  // APB RESPONSE
  // Every access but a commit is answered in its first access cycle, from
  // flops loaded in the setup phase.
  reg pready_reg;
  reg pready_next;
  reg pslverr_reg;
  reg [WORD_W-1:0] prdata_reg;

  wire commit_setup = setup && s_apb_pwrite && (register_address == `ATW_REG_COMMIT) &&
      write_bits[0];
  wire write_done = access_done && s_apb_pwrite && !pslverr_reg;
  wire commit_done = access_done && commit_busy_reg;

  assign validate_start = commit_setup;
  assign commit_accept  = commit_done && validate_pass;
  assign config_write   = write_done && config_hit;

  wire commit_reject = commit_done && !validate_pass;
  wire ctrl_write = write_done && (register_address == `ATW_REG_CTRL);
  wire irq_raw_write = write_done && (register_address == `ATW_REG_IRQ_RAW);
  wire irq_enable_write = write_done && (register_address == `ATW_REG_IRQ_ENABLE);
  wire log_clear_write = write_done && (register_address == `ATW_REG_ERROR_LOG_CLEAR);
  wire counter_clear_write = write_done && (register_address == `ATW_REG_COUNTER_CLEAR);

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
      pready_reg <= pready_next;
      if (setup) begin
        pslverr_reg <= access_error;
        prdata_reg  <= (s_apb_pwrite || access_error) ? {WORD_W{1'b0}} : read_value;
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

  // ABORT AND SOFT RESET SEQUENCE
  // Drain for at least four cycles so that the idle inputs reflect the
  // request, then hold the engine in reset for two cycles.
  wire abort_request = ctrl_write && write_bits[CTRL_ABORT];
  wire soft_request = ctrl_write && write_bits[CTRL_SOFT_RESET];

  always @(*) begin
    seq_state_next = seq_state_reg;
    seq_count_next = seq_count_reg;
    seq_soft_next  = seq_soft_reg;
    case (seq_state_reg)
      SEQ_IDLE: begin
        if (abort_request || soft_request) begin
          seq_state_next = SEQ_DRAIN;
          seq_count_next = 2'd0;
          seq_soft_next  = soft_request;
        end
      end
      SEQ_DRAIN: begin
        if (soft_request) begin
          seq_soft_next = 1'b1;
        end
        if (seq_count_reg != DRAIN_MIN_COUNT) begin
          seq_count_next = seq_count_reg + 2'd1;
        end else if (reads_idle && writes_idle) begin
          seq_state_next = SEQ_FLUSH;
          seq_count_next = 2'd0;
        end
      end
      default: begin
        if (soft_request) begin
          seq_soft_next = 1'b1;
        end
        if (seq_count_reg == FLUSH_LAST_COUNT) begin
          seq_state_next = SEQ_IDLE;
          seq_count_next = 2'd0;
        end else begin
          seq_count_next = seq_count_reg + 2'd1;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_state_reg     <= SEQ_IDLE;
      seq_count_reg     <= 2'd0;
      seq_soft_reg      <= 1'b0;
      drain_request_reg <= 1'b0;
      flush_reg         <= 1'b0;
    end else begin
      seq_state_reg     <= seq_state_next;
      seq_count_reg     <= seq_count_next;
      seq_soft_reg      <= seq_soft_next;
      drain_request_reg <= (seq_state_next != SEQ_IDLE);
      flush_reg         <= (seq_state_next == SEQ_FLUSH);
    end
  end

  assign drain_request = drain_request_reg;
  assign engine_rst_n  = rst_n && !flush_reg;

  // CONTROL
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg     <= 1'b0;
      abort_done_reg <= 1'b0;
    end else begin
      if (ctrl_write && s_apb_pstrb[0]) begin
        enable_reg <= s_apb_pwdata[CTRL_ENABLE];
      end
      if (seq_finish) begin
        enable_reg <= 1'b0;
      end

      if (ctrl_write && write_bits[CTRL_ENABLE]) begin
        abort_done_reg <= 1'b0;
      end
      if (abort_finish) begin
        abort_done_reg <= 1'b1;
      end
      if (soft_finish) begin
        abort_done_reg <= 1'b0;
      end
    end
  end

  assign ctrl_enable = enable_reg;

  // COMMIT STATUS
  // An applied set reports applied only when it is the newest commit: no newer
  // set waits behind it and no newer commit was rejected.
  always @(posedge clk) begin
    if (!rst_n) begin
      result_reg   <= RESULT_NONE;
      rule_reg     <= {RULE_W{1'b0}};
      rule_eye_reg <= 1'b0;
    end else begin
      if (soft_finish) begin
        result_reg   <= RESULT_NONE;
        rule_reg     <= {RULE_W{1'b0}};
        rule_eye_reg <= 1'b0;
      end
      if (set_applied && !set_pending && (result_reg == RESULT_PENDING)) begin
        result_reg   <= RESULT_APPLIED;
        rule_reg     <= {RULE_W{1'b0}};
        rule_eye_reg <= 1'b0;
      end
      if (commit_accept) begin
        result_reg   <= RESULT_PENDING;
        rule_reg     <= {RULE_W{1'b0}};
        rule_eye_reg <= 1'b0;
      end
      if (commit_reject) begin
        result_reg   <= RESULT_REJECTED;
        rule_reg     <= validate_rule;
        rule_eye_reg <= validate_eye;
      end
    end
  end

  // LAST BAND AND TIMESTAMP
  always @(posedge clk) begin
    if (!rst_n) begin
      last_band_valid_reg  <= 1'b0;
      last_band_reg        <= {BAND_W{1'b0}};
      last_band_status_reg <= 4'd0;
      last_timestamp_reg   <= {WORD_W{1'b0}};
    end else begin
      if (soft_finish) begin
        last_band_valid_reg  <= 1'b0;
        last_band_reg        <= {BAND_W{1'b0}};
        last_band_status_reg <= 4'd0;
        last_timestamp_reg   <= {WORD_W{1'b0}};
      end
      if (band_done_valid) begin
        last_band_valid_reg  <= 1'b1;
        last_band_reg        <= band_done_band;
        last_band_status_reg <= band_done_status;
      end
      if (ev_band_latched) begin
        last_timestamp_reg <= ev_latched_timestamp;
      end
    end
  end

  // ERROR LOGS
  // A log keeps its first failure. A failure in the cycle of a clear is kept.
  wire read_log_clear = soft_finish || (log_clear_write && write_bits[LOG_CLEAR_READ]);
  wire write_log_clear = soft_finish || (log_clear_write && write_bits[LOG_CLEAR_WRITE]);

  always @(posedge clk) begin
    if (!rst_n) begin
      read_log_valid_reg  <= 1'b0;
      read_log_addr_reg   <= {ADDR_W{1'b0}};
      read_log_band_reg   <= {BAND_W{1'b0}};
      write_log_valid_reg <= 1'b0;
      write_log_addr_reg  <= {ADDR_W{1'b0}};
      write_log_band_reg  <= {BAND_W{1'b0}};
    end else begin
      if (read_log_clear) begin
        read_log_valid_reg <= 1'b0;
        read_log_addr_reg  <= {ADDR_W{1'b0}};
        read_log_band_reg  <= {BAND_W{1'b0}};
      end
      if (ev_read_error && (!read_log_valid_reg || read_log_clear)) begin
        read_log_valid_reg <= 1'b1;
        read_log_addr_reg  <= ev_read_error_addr;
        read_log_band_reg  <= ev_read_error_band;
      end

      if (write_log_clear) begin
        write_log_valid_reg <= 1'b0;
        write_log_addr_reg  <= {ADDR_W{1'b0}};
        write_log_band_reg  <= {BAND_W{1'b0}};
      end
      if (ev_write_error && (!write_log_valid_reg || write_log_clear)) begin
        write_log_valid_reg <= 1'b1;
        write_log_addr_reg  <= ev_write_error_addr;
        write_log_band_reg  <= ev_write_error_band;
      end
    end
  end

  // COUNTERS
  // Saturating at all ones. An event in the cycle of a clear restarts the
  // count from that event.
  wire band_late = band_done_valid && band_done_status[`ATW_STATUS_LATE];

  reg [BAND_W-1:0] counter_step[0:COUNTERS-1];
  reg [WORD_W:0] counter_sum[0:COUNTERS-1];
  reg [COUNTERS-1:0] counter_clear;

  always @(*) begin
    counter_step[COUNT_BANDS_DONE]     = {{(BAND_W - 1) {1'b0}}, band_done_valid};
    counter_step[COUNT_BANDS_STALE]    = {{(BAND_W - 1) {1'b0}}, ev_stale};
    counter_step[COUNT_BANDS_LATE]     = {{(BAND_W - 1) {1'b0}}, band_late};
    counter_step[COUNT_BANDS_DROPPED]  = ev_overrun ? ev_bands_dropped : {BAND_W{1'b0}};
    counter_step[COUNT_READ_ERRORS]    = {{(BAND_W - 1) {1'b0}}, ev_read_error};
    counter_step[COUNT_WRITE_ERRORS]   = {{(BAND_W - 1) {1'b0}}, ev_write_error};
    counter_step[COUNT_POSES_ACCEPTED] = {{(BAND_W - 1) {1'b0}}, ev_pose_accepted};
    counter_step[COUNT_POSES_DROPPED]  = {{(BAND_W - 1) {1'b0}}, ev_pose_dropped};
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
      counter_clear[counter] = soft_finish || (counter_clear_write && write_bits[counter]);
      counter_sum[counter] = {1'b0, counter_reg[counter]} +
          {{(WORD_W + 1 - BAND_W) {1'b0}}, counter_step[counter]};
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
          counter_reg[counter] <= {{(WORD_W - BAND_W) {1'b0}}, counter_step[counter]};
        end else if (counter_sum[counter][WORD_W]) begin
          counter_reg[counter] <= {WORD_W{1'b1}};
        end else begin
          counter_reg[counter] <= counter_sum[counter][WORD_W-1:0];
        end
      end
    end
  end

  // INTERRUPTS
  // Sources set their raw bit in the cycle of a clear too, and the soft reset
  // keeps the enables so that its own completion can be signalled.
  reg [IRQ_W-1:0] irq_set;
  reg [IRQ_W-1:0] irq_clear;
  reg [IRQ_W-1:0] irq_raw_next;
  reg [IRQ_W-1:0] irq_enable_next;

  always @(*) begin
    irq_set = {IRQ_W{1'b0}};
    irq_set[IRQ_BAND_DONE] = band_done_valid;
    irq_set[IRQ_COMMIT_APPLIED] = set_applied;
    irq_set[IRQ_COMMIT_REJECTED] = commit_reject;
    irq_set[IRQ_ABORT_DONE] = abort_finish;
    irq_set[IRQ_SOFT_RESET_DONE] = soft_finish;
    irq_set[IRQ_STALE] = ev_stale;
    irq_set[IRQ_LATE] = band_late;
    irq_set[IRQ_OVERRUN] = ev_overrun;
    irq_set[IRQ_READ_ERROR] = ev_read_error;
    irq_set[IRQ_WRITE_ERROR] = ev_write_error;
    irq_set[IRQ_POSE_ERROR] = ev_pose_dropped;

    irq_clear = irq_raw_write ? write_bits[IRQ_W-1:0] : {IRQ_W{1'b0}};
    if (soft_finish) begin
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
