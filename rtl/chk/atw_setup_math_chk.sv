// Bound checker for the setup arithmetic sequencer and its setup-float units.
module atw_setup_math_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         s_job_valid,
    input logic         s_job_ready,
    input logic         s_job_eye,
    input logic [  5:0] s_job_band,
    input logic [  5:0] s_job_tile_x,
    input logic         s_job_new_band_eye,
    input logic [111:0] s_job_pose,
    input logic [287:0] s_job_a,
    input logic [287:0] s_job_b,
    input logic [ 47:0] s_job_normal,
    input logic [ 31:0] s_job_rho,
    input logic         m_tile_valid,
    input logic         m_tile_ready,
    input logic [368:0] m_tile_g,
    input logic         m_tile_eye,
    input logic [  5:0] m_tile_band,
    input logic [  5:0] m_tile_x,
    input logic         running,
    input logic         start,
    input logic         mul_issue,
    input logic         add_issue,
    input logic         add_load,
    input logic         add_a_zero,
    input logic [ 43:0] read_a,
    input logic [ 43:0] read_b,
    input logic         mul_result_valid,
    input logic [  5:0] mul_result_tag,
    input logic [ 43:0] mul_result,
    input logic         add_result_valid,
    input logic [  5:0] add_result_tag,
    input logic [ 43:0] add_result
);

  function automatic logic normalized(logic [43:0] value);
    if (value[31:0] == 32'd0) return value[43:32] == 12'd0;
    return value[31] != value[30];
  endfunction

  logic job_take;
  logic [781:0] job_payload;

  assign job_take = s_job_valid && s_job_ready;
  assign job_payload = {
    s_job_eye,
    s_job_band,
    s_job_tile_x,
    s_job_new_band_eye,
    s_job_pose,
    s_job_a,
    s_job_b,
    s_job_normal,
    s_job_rho
  };

  // RESET
  a_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !s_job_ready && !m_tile_valid)
  else $error("atw_setup_math: handshake active after reset");

  // JOB HANDSHAKE
  // The sequencer reads raw inputs from the port while it runs, so the job
  // must be held from its first valid cycle until it is taken.
  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_job_valid && !s_job_ready |=> s_job_valid &&
      $stable(
      job_payload
  ))
  else $error("atw_setup_math: job dropped or changed before it was taken");

  a_job_present_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> s_job_valid)
  else $error("atw_setup_math: sequencer running without a job");

  a_ready_single_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) s_job_ready |=> !s_job_ready)
  else $error("atw_setup_math: s_job_ready held for more than one cycle");

  // TILE HANDSHAKE
  a_tile_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_tile_valid && !m_tile_ready |=> m_tile_valid &&
      $stable(
      {m_tile_g, m_tile_eye, m_tile_band, m_tile_x}
  ))
  else $error("atw_setup_math: tile output dropped or changed before m_tile_ready");

  // ONE TILE PER JOB
  a_tile_with_job :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(m_tile_valid) |-> job_take)
  else $error("atw_setup_math: tile output without a job taken");

  a_job_with_tile :
  assert property (@(posedge clk) disable iff (!rst_n) job_take |-> $rose(m_tile_valid))
  else $error("atw_setup_math: job taken without a new tile output");

  a_tile_echo :
  assert property (@(posedge clk) disable iff (!rst_n) job_take |->
      m_tile_eye == s_job_eye && m_tile_band == s_job_band && m_tile_x == s_job_tile_x)
  else $error("atw_setup_math: tile output does not carry its job's position");

  // BAND CONSTANTS
  logic constants_valid;
  logic constants_eye;
  logic [5:0] constants_band;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      constants_valid <= 1'b0;
    end else if (start && s_job_new_band_eye) begin
      constants_valid <= 1'b1;
      constants_eye   <= s_job_eye;
      constants_band  <= s_job_band;
    end
  end

  a_constants_of_this_eye :
  assert property (@(posedge clk) disable iff (!rst_n) start && !s_job_new_band_eye |->
      constants_valid && constants_eye == s_job_eye && constants_band == s_job_band)
  else $error("atw_setup_math: tile job without band constants of its band and eye");

  // SETUP-FLOAT OPERANDS
  // The multiplier's three-way normalize relies on normalized operands.
  a_mul_operands_normal :
  assert property (@(posedge clk) disable iff (!rst_n) mul_issue |-> normalized(
      read_a
  ) && normalized(
      read_b
  ))
  else $error("atw_setup_math: multiplier operand not normalized");

  a_add_a_normal :
  assert property (@(posedge clk) disable iff (!rst_n) add_issue && !add_a_zero |-> normalized(
      read_a
  ))
  else $error("atw_setup_math: adder operand a not normalized");

  a_add_b_normal :
  assert property (@(posedge clk) disable iff (!rst_n) add_issue && !add_load |-> normalized(
      read_b
  ))
  else $error("atw_setup_math: adder operand b not normalized");

  a_mul_result_normal :
  assert property (@(posedge clk) disable iff (!rst_n) mul_result_valid |-> normalized(mul_result))
  else $error("atw_setup_math: multiplier result not normalized");

  a_add_result_normal :
  assert property (@(posedge clk) disable iff (!rst_n) add_result_valid |-> normalized(add_result))
  else $error("atw_setup_math: adder result not normalized");

  a_write_ports_apart :
  assert property (@(posedge clk) disable iff (!rst_n) mul_result_valid && add_result_valid |->
      mul_result_tag != add_result_tag)
  else $error("atw_setup_math: both units write register %0d", mul_result_tag);

  a_units_idle_between_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) !running |-> !mul_issue && !add_issue)
  else $error("atw_setup_math: unit issued while no job runs");

endmodule

bind atw_setup_math atw_setup_math_chk u_atw_setup_math_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_job_valid       (s_job_valid),
    .s_job_ready       (s_job_ready),
    .s_job_eye         (s_job_eye),
    .s_job_band        (s_job_band),
    .s_job_tile_x      (s_job_tile_x),
    .s_job_new_band_eye(s_job_new_band_eye),
    .s_job_pose        (s_job_pose),
    .s_job_a           (s_job_a),
    .s_job_b           (s_job_b),
    .s_job_normal      (s_job_normal),
    .s_job_rho         (s_job_rho),
    .m_tile_valid      (m_tile_valid),
    .m_tile_ready      (m_tile_ready),
    .m_tile_g          (m_tile_g),
    .m_tile_eye        (m_tile_eye),
    .m_tile_band       (m_tile_band),
    .m_tile_x          (m_tile_x),
    .running           (running_reg),
    .start             (start),
    .mul_issue         (mul_issue),
    .add_issue         (add_issue),
    .add_load          (add_load),
    .add_a_zero        (add_a_zero),
    .read_a            (read_a),
    .read_b            (read_b),
    .mul_result_valid  (mul_result_valid),
    .mul_result_tag    (mul_result_tag),
    .mul_result        (mul_result),
    .add_result_valid  (add_result_valid),
    .add_result_tag    (add_result_tag),
    .add_result        (add_result)
);
