// Equivalence miter of atw_regs_config and its m18 mutant.
`include "atw_defines.vh"

module m18_miter #(
    parameter AXI_ADDR_WIDTH = 40
) (
    input wire clk,
    input wire rst_n,

    input wire [11:2] address,
    input wire        write_enable,
    input wire [31:0] write_data,
    input wire [ 3:0] write_strobe,
    input wire        validate_start,
    input wire        commit_accept,
    input wire        display_vsync,
    input wire        pipeline_idle
);

  localparam WORDS = 57;

  // ORIGINAL OUTPUTS
  wire                        gold_config_hit;
  wire [                31:0] gold_read_data;
  wire                        gold_validate_done;
  wire                        gold_validate_pass;
  wire [                 7:0] gold_validate_rule;
  wire                        gold_validate_eye;
  wire                        gold_set_pending;
  wire                        gold_set_due;
  wire                        gold_set_applied;
  wire [                11:0] gold_cfg_out_width;
  wire [                11:0] gold_cfg_out_height;
  wire [                11:0] gold_cfg_active_start;
  wire [                 5:0] gold_cfg_band_lead;
  wire [                31:0] gold_cfg_stale_limit;
  wire [ 2*`ATW_MATRIX_W-1:0] gold_cfg_a;
  wire [ 2*`ATW_MATRIX_W-1:0] gold_cfg_b;
  wire [2*AXI_ADDR_WIDTH-1:0] gold_cfg_src_base;
  wire [  2*`ATW_COORD_W-1:0] gold_cfg_src_width;
  wire [  2*`ATW_COORD_W-1:0] gold_cfg_src_height;
  wire [  2*`ATW_PITCH_W-1:0] gold_cfg_src_pitch;
  wire [2*AXI_ADDR_WIDTH-1:0] gold_cfg_plane_base;
  wire [2*AXI_ADDR_WIDTH-1:0] gold_cfg_out_base;
  wire [  2*`ATW_PITCH_W-1:0] gold_cfg_out_pitch;

  // MUTANT OUTPUTS
  wire                        gate_config_hit;
  wire [                31:0] gate_read_data;
  wire                        gate_validate_done;
  wire                        gate_validate_pass;
  wire [                 7:0] gate_validate_rule;
  wire                        gate_validate_eye;
  wire                        gate_set_pending;
  wire                        gate_set_due;
  wire                        gate_set_applied;
  wire [                11:0] gate_cfg_out_width;
  wire [                11:0] gate_cfg_out_height;
  wire [                11:0] gate_cfg_active_start;
  wire [                 5:0] gate_cfg_band_lead;
  wire [                31:0] gate_cfg_stale_limit;
  wire [ 2*`ATW_MATRIX_W-1:0] gate_cfg_a;
  wire [ 2*`ATW_MATRIX_W-1:0] gate_cfg_b;
  wire [2*AXI_ADDR_WIDTH-1:0] gate_cfg_src_base;
  wire [  2*`ATW_COORD_W-1:0] gate_cfg_src_width;
  wire [  2*`ATW_COORD_W-1:0] gate_cfg_src_height;
  wire [  2*`ATW_PITCH_W-1:0] gate_cfg_src_pitch;
  wire [2*AXI_ADDR_WIDTH-1:0] gate_cfg_plane_base;
  wire [2*AXI_ADDR_WIDTH-1:0] gate_cfg_out_base;
  wire [  2*`ATW_PITCH_W-1:0] gate_cfg_out_pitch;

  // ORIGINAL
  atw_regs_config #(
      .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH)
  ) gold (
      .clk             (clk),
      .rst_n           (rst_n),
      .address         (address),
      .write_enable    (write_enable),
      .write_data      (write_data),
      .write_strobe    (write_strobe),
      .config_hit      (gold_config_hit),
      .read_data       (gold_read_data),
      .validate_start  (validate_start),
      .validate_done   (gold_validate_done),
      .validate_pass   (gold_validate_pass),
      .validate_rule   (gold_validate_rule),
      .validate_eye    (gold_validate_eye),
      .commit_accept   (commit_accept),
      .display_vsync   (display_vsync),
      .pipeline_idle   (pipeline_idle),
      .set_pending     (gold_set_pending),
      .set_due         (gold_set_due),
      .set_applied     (gold_set_applied),
      .cfg_out_width   (gold_cfg_out_width),
      .cfg_out_height  (gold_cfg_out_height),
      .cfg_active_start(gold_cfg_active_start),
      .cfg_band_lead   (gold_cfg_band_lead),
      .cfg_stale_limit (gold_cfg_stale_limit),
      .cfg_a           (gold_cfg_a),
      .cfg_b           (gold_cfg_b),
      .cfg_src_base    (gold_cfg_src_base),
      .cfg_src_width   (gold_cfg_src_width),
      .cfg_src_height  (gold_cfg_src_height),
      .cfg_src_pitch   (gold_cfg_src_pitch),
      .cfg_plane_base  (gold_cfg_plane_base),
      .cfg_out_base    (gold_cfg_out_base),
      .cfg_out_pitch   (gold_cfg_out_pitch)
  );

  // MUTANT
  atw_regs_config_mutant #(
      .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH)
  ) gate (
      .clk             (clk),
      .rst_n           (rst_n),
      .address         (address),
      .write_enable    (write_enable),
      .write_data      (write_data),
      .write_strobe    (write_strobe),
      .config_hit      (gate_config_hit),
      .read_data       (gate_read_data),
      .validate_start  (validate_start),
      .validate_done   (gate_validate_done),
      .validate_pass   (gate_validate_pass),
      .validate_rule   (gate_validate_rule),
      .validate_eye    (gate_validate_eye),
      .commit_accept   (commit_accept),
      .display_vsync   (display_vsync),
      .pipeline_idle   (pipeline_idle),
      .set_pending     (gate_set_pending),
      .set_due         (gate_set_due),
      .set_applied     (gate_set_applied),
      .cfg_out_width   (gate_cfg_out_width),
      .cfg_out_height  (gate_cfg_out_height),
      .cfg_active_start(gate_cfg_active_start),
      .cfg_band_lead   (gate_cfg_band_lead),
      .cfg_stale_limit (gate_cfg_stale_limit),
      .cfg_a           (gate_cfg_a),
      .cfg_b           (gate_cfg_b),
      .cfg_src_base    (gate_cfg_src_base),
      .cfg_src_width   (gate_cfg_src_width),
      .cfg_src_height  (gate_cfg_src_height),
      .cfg_src_pitch   (gate_cfg_src_pitch),
      .cfg_plane_base  (gate_cfg_plane_base),
      .cfg_out_base    (gate_cfg_out_base),
      .cfg_out_pitch   (gate_cfg_out_pitch)
  );

  // START STATE
  // Both copies power up in the same state, which is otherwise free, and reset may come at any
  // cycle or never.
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  // STATE CORRESPONDENCE
  wire [WORDS-1:0] words_equal;

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : gen_word
      assign words_equal[word] = (gold.shadow_word_reg[word] == gate.shadow_word_reg[word]);
    end
  endgenerate

  wire state_equal = (gold.pending_valid_reg == gate.pending_valid_reg) &&
      (gold.due_valid_reg == gate.due_valid_reg) &&
      (gold.pending_set_reg == gate.pending_set_reg) &&
      (gold.due_set_reg == gate.due_set_reg) &&
      (gold.active_set_reg == gate.active_set_reg) && (&words_equal);

  // VALIDATION CUT
  // The validation pipeline is the same module in both copies. Its outputs are free, and equal
  // in both as long as its inputs are, which is asserted below.
  wire check_inputs_equal = (gold.u_check.start == gate.u_check.start) &&
      (gold.u_check.out_width == gate.u_check.out_width) &&
      (gold.u_check.out_height == gate.u_check.out_height) &&
      (gold.u_check.active_start == gate.u_check.active_start) &&
      (gold.u_check.band_lead == gate.u_check.band_lead) &&
      (gold.u_check.src_size == gate.u_check.src_size) &&
      (gold.u_check.src_base == gate.u_check.src_base) &&
      (gold.u_check.src_pitch == gate.u_check.src_pitch) &&
      (gold.u_check.plane_base == gate.u_check.plane_base) &&
      (gold.u_check.out_base == gate.u_check.out_base) &&
      (gold.u_check.out_pitch == gate.u_check.out_pitch);
  wire check_outputs_equal = (gold_validate_done == gate_validate_done) &&
      (gold_validate_pass == gate_validate_pass) && (gold_validate_rule == gate_validate_rule) &&
      (gold_validate_eye == gate_validate_eye);

  // PROPERTIES
  always @* begin
    if (first_reg) begin
      assume (state_equal);
    end
    assume (check_outputs_equal);

    assert (state_equal);
    assert (check_inputs_equal);

    assert (gold_config_hit == gate_config_hit);
    assert (gold_read_data == gate_read_data);
    assert (gold_set_pending == gate_set_pending);
    assert (gold_set_due == gate_set_due);
    assert (gold_set_applied == gate_set_applied);
    assert (gold_cfg_out_width == gate_cfg_out_width);
    assert (gold_cfg_out_height == gate_cfg_out_height);
    assert (gold_cfg_active_start == gate_cfg_active_start);
    assert (gold_cfg_band_lead == gate_cfg_band_lead);
    assert (gold_cfg_stale_limit == gate_cfg_stale_limit);
    assert (gold_cfg_a == gate_cfg_a);
    assert (gold_cfg_b == gate_cfg_b);
    assert (gold_cfg_src_base == gate_cfg_src_base);
    assert (gold_cfg_src_width == gate_cfg_src_width);
    assert (gold_cfg_src_height == gate_cfg_src_height);
    assert (gold_cfg_src_pitch == gate_cfg_src_pitch);
    assert (gold_cfg_plane_base == gate_cfg_plane_base);
    assert (gold_cfg_out_base == gate_cfg_out_base);
    assert (gold_cfg_out_pitch == gate_cfg_out_pitch);
  end

endmodule
