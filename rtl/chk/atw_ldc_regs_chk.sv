// Bound checker for the APB slave, commit, sets, control requests and counters of atw_ldc_regs.
`include "atw_ldc_defines.vh"

module atw_ldc_regs_chk #(
    parameter int AXI_ADDR_WIDTH = 40,
    // Same packing as the configuration sets of atw_ldc_regs_config
    parameter int SET_W = 2 * AXI_ADDR_WIDTH + 2 * `ATW_LDC_PITCH_W + 4 * `ATW_LDC_COORD_W +
        `ATW_LDC_GRID_LOG2_W + `ATW_LDC_RGB_W,
    parameter int COUNTERS = `ATW_LDC_COUNTERS,
    parameter int IRQ_W = `ATW_LDC_IRQ_SOURCES,
    // Operands of the extent products in atw_ldc_regs_check
    parameter int BLOCK_W = `ATW_LDC_PITCH_W - 6,
    parameter int SRC_ROWS_W = `ATW_LDC_COORD_W,
    parameter int MESH_ROWS_W = 9
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           s_apb_psel,
    input logic                           s_apb_penable,
    input logic                           s_apb_pwrite,
    input logic [                   11:0] s_apb_paddr,
    input logic [                   31:0] s_apb_pwdata,
    input logic [                    3:0] s_apb_pstrb,
    input logic [                   31:0] s_apb_prdata,
    input logic                           s_apb_pready,
    input logic                           s_apb_pslverr,
    input logic                           vsync_pulse,
    input logic                           set_apply,
    input logic                           ev_abort_done,
    input logic                           ev_soft_reset,
    input logic                           ctrl_enable,
    input logic                           abort_request,
    input logic                           soft_reset_request,
    input logic                           set_due,
    input logic                           irq,
    input logic                           abort_running,
    input logic                           soft_running,
    input logic                           commit_busy,
    input logic                           commit_accept,
    input logic                           commit_reject,
    input logic                           validate_start,
    input logic                           validate_done,
    input logic                           product_valid,
    input logic [            BLOCK_W-1:0] src_blocks,
    input logic [         SRC_ROWS_W-1:0] src_rows,
    input logic [ BLOCK_W+SRC_ROWS_W-1:0] src_product,
    input logic [            BLOCK_W-1:0] mesh_blocks,
    input logic [        MESH_ROWS_W-1:0] mesh_rows,
    input logic [BLOCK_W+MESH_ROWS_W-1:0] mesh_product,
    input logic [                    1:0] result,
    input logic [                    7:0] rule,
    input logic [              IRQ_W-1:0] irq_raw,
    input logic [              IRQ_W-1:0] irq_enable,
    input logic [                   31:0] counters          [COUNTERS],
    input logic [           COUNTERS-1:0] counter_clear,
    input logic [           COUNTERS-1:0] counter_event,
    input logic                           set_pending,
    input logic [              SET_W-1:0] pending_set,
    input logic [              SET_W-1:0] due_set,
    input logic [              SET_W-1:0] active_set
);

  localparam int MAX_WAIT_STATES = 8;
  localparam int VALIDATION_CYCLES = 6;
  localparam int PRODUCT_CYCLES = 2;
  localparam int WORD_W = 32;
  localparam logic [1:0] RESULT_REJECTED = 2'd3;

  logic access_phase;
  assign access_phase = s_apb_psel && s_apb_penable;

  // WAIT STATES
  int wait_states;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_states <= 0;
    end else begin
      wait_states <= (access_phase && !s_apb_pready) ? wait_states + 1 : 0;
    end
  end

  // RESET
  // A reset may last one cycle, and the sampled values of that edge are still those from before
  // it. A property that looks back one cycle is therefore checked only when the edge before was
  // out of reset.
  logic previous_valid;

  always_ff @(posedge clk) begin
    previous_valid <= rst_n;
  end

  a_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready)
  else $error("atw_ldc_regs: PREADY high in reset");

  a_requests_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !abort_request && !soft_reset_request && !irq)
  else $error("atw_ldc_regs: request or irq right after reset");

  // APB RESPONSE
  a_pready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready |-> access_phase)
  else $error("atw_ldc_regs: PREADY outside an access phase");

  a_pslverr_only_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_pready)
  else $error("atw_ldc_regs: PSLVERR outside the completing access cycle");

  a_prdata_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s_apb_pready && !s_apb_pwrite && !s_apb_pslverr) |-> s_apb_prdata == 32'd0)
  else $error("atw_ldc_regs: PRDATA nonzero outside a completing read");

  a_wait_states_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) wait_states <= MAX_WAIT_STATES)
  else $error("atw_ldc_regs: access held for more than %0d wait states", MAX_WAIT_STATES);

  a_wait_only_for_commit :
  assert property (@(posedge clk) disable iff (!rst_n) access_phase && !s_apb_pready |-> commit_busy)
  else $error("atw_ldc_regs: wait state on an access other than a commit");

  a_master_holds_access :
  assert property (@(posedge clk) disable iff (!rst_n) access_phase && !s_apb_pready |=>
      access_phase && $stable(
      {s_apb_pwrite, s_apb_paddr, s_apb_pwdata, s_apb_pstrb}
  ))
  else $error("atw_ldc_regs: APB master changed a held access");

  a_setup_precedes_access :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      access_phase
  ) |-> $past(
      s_apb_psel && !s_apb_penable
  ))
  else $error("atw_ldc_regs: APB access phase without a setup phase");

  // COMMIT
  a_commit_after_validation :
  assert property (@(posedge clk) disable iff (!rst_n) commit_busy && s_apb_pready |-> $past(
      validate_done
  ))
  else $error("atw_ldc_regs: commit completed before validation");

  a_commit_never_errs :
  assert property (@(posedge clk) disable iff (!rst_n) commit_busy |-> !s_apb_pslverr)
  else $error("atw_ldc_regs: PSLVERR on a commit");

  a_commit_outcome_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_accept && commit_reject))
  else $error("atw_ldc_regs: commit both accepted and rejected");

  a_reject_reported :
  assert property (@(posedge clk) disable iff (!rst_n) commit_reject |=>
      result == RESULT_REJECTED && rule >= 8'd1 && rule <= 8'd7)
  else $error("atw_ldc_regs: rejected commit not reported with a rule");

  // One $stable of the three sets together, because a single property with three or more
  // sampled-value calls slows the whole simulation several times over.
  a_reject_keeps_sets :
  assert property (@(posedge clk) disable iff (!rst_n) commit_reject && !vsync_pulse &&
      !set_apply |=> $stable(
      {pending_set, due_set, active_set}
  ))
  else $error("atw_ldc_regs: rejected commit changed a configuration set");

  // VALIDATION
  a_validation_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) validate_start |-> ##VALIDATION_CYCLES
      validate_done)
  else $error("atw_ldc_regs: validation not done %0d cycles after its start", VALIDATION_CYCLES);

  a_validation_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) validate_done |-> $past(
      validate_start, VALIDATION_CYCLES
  ))
  else $error("atw_ldc_regs: validation done without a start %0d cycles before", VALIDATION_CYCLES);

  // The extent products are added up from partial products over two stages.
  logic [ BLOCK_W+SRC_ROWS_W-1:0] src_product_expected;
  logic [BLOCK_W+MESH_ROWS_W-1:0] mesh_product_expected;
  assign src_product_expected  = src_blocks * src_rows;
  assign mesh_product_expected = mesh_blocks * mesh_rows;

  a_src_product :
  assert property (@(posedge clk) disable iff (!rst_n) product_valid |-> src_product == $past(
      src_product_expected, PRODUCT_CYCLES
  ))
  else $error("atw_ldc_regs: source extent product differs from its operands");

  a_mesh_product :
  assert property (@(posedge clk) disable iff (!rst_n) product_valid |-> mesh_product == $past(
      mesh_product_expected, PRODUCT_CYCLES
  ))
  else $error("atw_ldc_regs: mesh extent product differs from its operands");

  // SETS
  a_pending_only_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_accept |=> $stable(pending_set))
  else $error("atw_ldc_regs: pending set changed without a commit");

  a_pending_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_accept |=> set_pending)
  else $error("atw_ldc_regs: accepted commit not pending");

  a_due_only_at_vsync :
  assert property (@(posedge clk) disable iff (!rst_n) !vsync_pulse |=> $stable(due_set))
  else $error("atw_ldc_regs: due set changed outside a vsync");

  a_due_from_pending :
  assert property (@(posedge clk) disable iff (!rst_n) vsync_pulse && set_pending |=>
      set_due && due_set == $past(
      pending_set
  ))
  else $error("atw_ldc_regs: vsync did not move the pending set to due");

  a_set_due_rises_after_vsync :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(set_due) |-> $past(vsync_pulse))
  else $error("atw_ldc_regs: set became due without a vsync");

  a_apply_needs_due :
  assert property (@(posedge clk) disable iff (!rst_n) set_apply |-> set_due)
  else $error("atw_ldc_regs: set_apply without a due set");

  a_active_only_after_apply :
  assert property (@(posedge clk) disable iff (!rst_n) !set_apply |=> $stable(active_set))
  else $error("atw_ldc_regs: active set changed outside the cycle after set_apply");

  a_apply_copies_due :
  assert property (@(posedge clk) disable iff (!rst_n) set_apply |=> active_set == $past(due_set))
  else $error("atw_ldc_regs: set_apply did not copy the due set");

  a_apply_empties_due :
  assert property (@(posedge clk) disable iff (!rst_n) set_apply && !(vsync_pulse && set_pending)
      |=> !set_due)
  else $error("atw_ldc_regs: due set still waiting after set_apply");

  // CONTROL REQUESTS
  a_requests_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(abort_request && soft_reset_request))
  else $error("atw_ldc_regs: abort and soft reset requested together");

  a_abort_request_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) abort_request |=> !abort_request)
  else $error("atw_ldc_regs: abort_request longer than one cycle");

  a_soft_reset_request_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) soft_reset_request |=> !soft_reset_request)
  else $error("atw_ldc_regs: soft_reset_request longer than one cycle");

  a_abort_request_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) abort_request |->
      abort_running && !soft_running && !$past(
      abort_running || soft_running
  ))
  else $error("atw_ldc_regs: abort requested while a sequence ran");

  a_soft_reset_request_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) soft_reset_request |->
      soft_running && !abort_running && !$past(
      abort_running || soft_running
  ))
  else $error("atw_ldc_regs: soft reset requested while a sequence ran");

  a_one_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) !(abort_running && soft_running))
  else $error("atw_ldc_regs: abort and soft reset both running");

  a_abort_ends_on_event :
  assert property (@(posedge clk) disable iff (!rst_n) previous_valid && $fell(
      abort_running
  ) |-> $past(
      ev_abort_done
  ))
  else $error("atw_ldc_regs: CTRL.ABORT cleared without ev_abort_done");

  a_soft_reset_ends_on_event :
  assert property (@(posedge clk) disable iff (!rst_n) previous_valid && $fell(
      soft_running
  ) |-> $past(
      ev_soft_reset
  ))
  else $error("atw_ldc_regs: CTRL.SOFT_RESET cleared without ev_soft_reset");

  a_sequence_end_clears_enable :
  assert property (@(posedge clk) disable iff (!rst_n) ev_abort_done || ev_soft_reset |=>
      !ctrl_enable)
  else $error("atw_ldc_regs: ENABLE still set after an abort or soft reset");

  // COUNTERS
  // The previous values are kept in flops here because Verilator shares the state of $past
  // between the iterations of a generate loop.
  logic [WORD_W-1:0] counters_previous[COUNTERS];
  logic [COUNTERS-1:0] counter_clear_previous;
  logic [COUNTERS-1:0] counter_event_previous;

  always_ff @(posedge clk) begin
    counters_previous <= counters;
    counter_clear_previous <= counter_clear;
    counter_event_previous <= counter_event;
  end

  genvar index;
  generate
    for (index = 0; index < COUNTERS; index = index + 1) begin : gen_counter
      logic [WORD_W-1:0] count;
      logic [WORD_W-1:0] count_previous;
      assign count = counters[index];
      assign count_previous = counters_previous[index];

      a_counter_monotonic :
      assert property (@(posedge clk) disable iff (!rst_n) previous_valid &&
          count < count_previous |-> counter_clear_previous[index])
      else
        $error(
            "atw_ldc_regs: counter %0d fell from %0d to %0d without a clear",
            index,
            count_previous,
            count
        );

      a_counter_saturates :
      assert property (@(posedge clk) disable iff (!rst_n) previous_valid &&
          count_previous == {WORD_W{1'b1}} && !counter_clear_previous[index] |->
          count == {WORD_W{1'b1}})
      else $error("atw_ldc_regs: counter %0d wrapped", index);

      a_counter_cleared :
      assert property (@(posedge clk) disable iff (!rst_n) previous_valid &&
          counter_clear_previous[index] |-> count == {WORD_W{1'b0}})
      else $error("atw_ldc_regs: counter %0d reads %0d after its clear", index, count);

      a_counter_rises_on_event :
      assert property (@(posedge clk) disable iff (!rst_n) previous_valid &&
          count > count_previous |-> counter_event_previous[index])
      else $error("atw_ldc_regs: counter %0d rose without an event", index);
    end
  endgenerate

  // INTERRUPT
  a_irq_matches_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_raw & irq_enable))
  else $error("atw_ldc_regs: irq differs from IRQ_STATUS");

endmodule

bind atw_ldc_regs atw_ldc_regs_chk #(
    .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH)
) u_atw_ldc_regs_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_apb_psel        (s_apb_psel),
    .s_apb_penable     (s_apb_penable),
    .s_apb_pwrite      (s_apb_pwrite),
    .s_apb_paddr       (s_apb_paddr),
    .s_apb_pwdata      (s_apb_pwdata),
    .s_apb_pstrb       (s_apb_pstrb),
    .s_apb_prdata      (s_apb_prdata),
    .s_apb_pready      (s_apb_pready),
    .s_apb_pslverr     (s_apb_pslverr),
    .vsync_pulse       (vsync_pulse),
    .set_apply         (set_apply),
    .ev_abort_done     (ev_abort_done),
    .ev_soft_reset     (ev_soft_reset),
    .ctrl_enable       (ctrl_enable),
    .abort_request     (abort_request),
    .soft_reset_request(soft_reset_request),
    .set_due           (set_due),
    .irq               (irq),
    .abort_running     (abort_running_reg),
    .soft_running      (soft_running_reg),
    .commit_busy       (commit_busy_reg),
    .commit_accept     (commit_accept),
    .commit_reject     (commit_reject),
    .validate_start    (validate_start),
    .validate_done     (validate_done),
    .product_valid     (u_config.u_check.stage_valid_reg[2]),
    .src_blocks        (u_config.u_check.src_blocks_reg),
    .src_rows          (u_config.u_check.src_rows_reg),
    .src_product       (u_config.u_check.src_product_reg),
    .mesh_blocks       (u_config.u_check.mesh_blocks_reg),
    .mesh_rows         (u_config.u_check.mesh_rows_reg),
    .mesh_product      (u_config.u_check.mesh_product_reg),
    .result            (result_reg),
    .rule              (rule_reg),
    .irq_raw           (irq_raw_reg),
    .irq_enable        (irq_enable_reg),
    .counters          (counter_reg),
    .counter_clear     (counter_clear),
    .counter_event     (counter_event_reg),
    .set_pending       (set_pending),
    .pending_set       (u_config.pending_set_reg),
    .due_set           (u_config.due_set_reg),
    .active_set        (u_config.active_set_reg)
);
