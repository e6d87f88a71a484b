// Bound checker for the APB slave, commit and drain sequencing of atw_regs.
`include "atw_defines.vh"

module atw_regs_chk #(
    parameter int AXI_ADDR_WIDTH = 40,
    // Same packing as the configuration sets of atw_regs_config
    parameter int SHARED_W = 12 + 12 + 12 + 6 + 32,
    parameter int MATRICES_W = 4 * `ATW_MATRIX_W,
    parameter int EYE_FIELDS_W = 4 * `ATW_COORD_W + 4 * `ATW_PITCH_W,
    parameter int SET_W = SHARED_W + MATRICES_W + EYE_FIELDS_W + 6 * AXI_ADDR_WIDTH
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_apb_psel,
    input logic             s_apb_penable,
    input logic             s_apb_pwrite,
    input logic [     11:0] s_apb_paddr,
    input logic [     31:0] s_apb_pwdata,
    input logic [      3:0] s_apb_pstrb,
    input logic [     31:0] s_apb_prdata,
    input logic             s_apb_pready,
    input logic             s_apb_pslverr,
    input logic             display_vsync,
    input logic             pipeline_idle,
    input logic             reads_idle,
    input logic             writes_idle,
    input logic             ctrl_enable,
    input logic             drain_request,
    input logic             engine_rst_n,
    input logic             set_due,
    input logic             irq,
    input logic             flush,
    input logic             seq_finish,
    input logic             commit_busy,
    input logic             commit_accept,
    input logic             commit_reject,
    input logic             validate_done,
    input logic             set_applied,
    input logic [     10:0] irq_raw,
    input logic [     10:0] irq_enable,
    input logic [SET_W-1:0] pending_set,
    input logic [SET_W-1:0] due_set,
    input logic [SET_W-1:0] active_set
);

  localparam int MAX_WAIT_STATES = 8;
  localparam int MIN_DRAIN_CYCLES = 4;

  logic access_phase;
  assign access_phase = s_apb_psel && s_apb_penable;

  // WAIT STATE AND DRAIN COUNTERS
  int wait_states;
  int drain_cycles;
  int flush_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_states  <= 0;
      drain_cycles <= 0;
      flush_cycles <= 0;
    end else begin
      wait_states  <= (access_phase && !s_apb_pready) ? wait_states + 1 : 0;
      drain_cycles <= (drain_request && !flush) ? drain_cycles + 1 : 0;
      flush_cycles <= flush ? flush_cycles + 1 : 0;
    end
  end

  // RESET
  a_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_apb_pready)
  else $error("atw_regs: PREADY high in reset");

  a_engine_reset_follows_port :
  assert property (@(posedge clk) !rst_n |-> !engine_rst_n)
  else $error("atw_regs: engine out of reset while rst_n is low");

  // APB HANDSHAKE
  a_pready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready |-> access_phase)
  else $error("atw_regs: PREADY outside an access phase");

  a_wait_states_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) wait_states <= MAX_WAIT_STATES)
  else $error("atw_regs: access held for more than %0d wait states", MAX_WAIT_STATES);

  a_wait_only_for_commit :
  assert property (@(posedge clk) disable iff (!rst_n) access_phase && !s_apb_pready |-> commit_busy)
  else $error("atw_regs: wait state on an access other than a commit");

  a_master_holds_access :
  assert property (@(posedge clk) disable iff (!rst_n) access_phase && !s_apb_pready |=>
      access_phase && $stable(
      {s_apb_pwrite, s_apb_paddr, s_apb_pwdata, s_apb_pstrb}
  ))
  else $error("atw_regs: APB master changed a held access");

  a_read_error_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready && s_apb_pslverr |->
      s_apb_prdata == 32'd0)
  else $error("atw_regs: read data on a failed access");

  // COMMIT
  a_commit_after_validation :
  assert property (@(posedge clk) disable iff (!rst_n) commit_busy && s_apb_pready |-> $past(
      validate_done
  ))
  else $error("atw_regs: commit completed before validation");

  a_commit_outcome_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_accept && commit_reject))
  else $error("atw_regs: commit both accepted and rejected");

  a_reject_keeps_sets :
  assert property (@(posedge clk) disable iff (!rst_n) commit_reject && !display_vsync &&
      !set_applied |=> $stable(
      pending_set
  ) && $stable(
      due_set
  ) && $stable(
      active_set
  ))
  else $error("atw_regs: rejected commit changed a configuration set");

  a_pending_only_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_accept |=> $stable(pending_set))
  else $error("atw_regs: pending set changed without a commit");

  a_due_only_at_vsync :
  assert property (@(posedge clk) disable iff (!rst_n) !display_vsync |=> $stable(due_set))
  else $error("atw_regs: due set changed outside a vsync");

  a_set_due_rises_after_vsync :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(set_due) |-> $past(display_vsync))
  else $error("atw_regs: set became due without a vsync");

  a_active_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(set_due && pipeline_idle) |=> $stable(
      active_set
  ))
  else $error("atw_regs: active set changed while no set was due or the pipeline was busy");

  a_due_applied_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) set_due && pipeline_idle |-> set_applied)
  else $error("atw_regs: due set not applied in an idle cycle");

  // DRAIN AND FLUSH
  a_flush_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      flush
  ) |-> $past(
      drain_cycles + 1 >= MIN_DRAIN_CYCLES && reads_idle && writes_idle
  ))
  else $error("atw_regs: flush before the engine drained");

  a_flush_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> flush_cycles < 2)
  else $error("atw_regs: flush longer than two cycles");

  a_flush_complete :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(flush) |=> flush)
  else $error("atw_regs: flush shorter than two cycles");

  a_flush_under_drain :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> drain_request)
  else $error("atw_regs: flush without a drain request");

  a_engine_reset_is_flush :
  assert property (@(posedge clk) disable iff (!rst_n) engine_rst_n == !flush)
  else $error("atw_regs: engine reset differs from the flush");

  a_finish_clears_enable :
  assert property (@(posedge clk) disable iff (!rst_n) seq_finish |=> !ctrl_enable && !drain_request)
  else $error("atw_regs: sequence finished with ENABLE set or drain still requested");

  // INTERRUPT
  a_irq_matches_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_raw & irq_enable))
  else $error("atw_regs: irq differs from IRQ_STATUS");

endmodule

bind atw_regs atw_regs_chk #(
    .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH)
) u_atw_regs_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .display_vsync(display_vsync),
    .pipeline_idle(pipeline_idle),
    .reads_idle   (reads_idle),
    .writes_idle  (writes_idle),
    .ctrl_enable  (ctrl_enable),
    .drain_request(drain_request),
    .engine_rst_n (engine_rst_n),
    .set_due      (set_due),
    .irq          (irq),
    .flush        (flush_reg),
    .seq_finish   (seq_finish),
    .commit_busy  (commit_busy_reg),
    .commit_accept(commit_accept),
    .commit_reject(commit_reject),
    .validate_done(validate_done),
    .set_applied  (set_applied),
    .irq_raw      (irq_raw_reg),
    .irq_enable   (irq_enable_reg),
    .pending_set  (u_config.pending_set_reg),
    .due_set      (u_config.due_set_reg),
    .active_set   (u_config.active_set_reg)
);
