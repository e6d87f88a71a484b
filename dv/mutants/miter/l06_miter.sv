// Equivalence miter of atw_ldc_filter and its l06 mutant.
`include "atw_ldc_defines.vh"

module l06_miter (
    input wire clk,
    input wire rst_n,

    input wire [`ATW_LDC_RGB_W-1:0] cfg_error_colour,
    input wire                      flush,

    input wire                                         texel_valid,
    input wire [`ATW_LDC_CHANNELS*`ATW_LDC_QUAD_W-1:0] texel_quad,
    input wire [`ATW_LDC_CHANNELS*`ATW_LDC_FRAC_W-1:0] texel_fx,
    input wire [`ATW_LDC_CHANNELS*`ATW_LDC_FRAC_W-1:0] texel_fy,
    input wire [                `ATW_LDC_CHANNELS-1:0] texel_channels,
    input wire [                `ATW_LDC_CHANNELS-1:0] texel_inside,
    input wire                                         texel_poison,
    input wire                                         texel_last,
    input wire                                         texel_sof,
    input wire                                         texel_eol,
    input wire                                         texel_eof,
    input wire                                         pixel_ready
);

  localparam CHANNELS = `ATW_LDC_CHANNELS;
  localparam RGB_W = `ATW_LDC_RGB_W;

  // ORIGINAL OUTPUTS
  wire             gold_texel_ready;
  wire             gold_pixel_valid;
  wire [RGB_W-1:0] gold_pixel_data;
  wire             gold_pixel_sof;
  wire             gold_pixel_eol;
  wire             gold_pixel_eof;
  wire             gold_filter_idle;

  // MUTANT OUTPUTS
  wire             gate_texel_ready;
  wire             gate_pixel_valid;
  wire [RGB_W-1:0] gate_pixel_data;
  wire             gate_pixel_sof;
  wire             gate_pixel_eol;
  wire             gate_pixel_eof;
  wire             gate_filter_idle;

  // ORIGINAL
  atw_ldc_filter gold (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_error_colour(cfg_error_colour),
      .flush           (flush),
      .texel_valid     (texel_valid),
      .texel_ready     (gold_texel_ready),
      .texel_quad      (texel_quad),
      .texel_fx        (texel_fx),
      .texel_fy        (texel_fy),
      .texel_channels  (texel_channels),
      .texel_inside    (texel_inside),
      .texel_poison    (texel_poison),
      .texel_last      (texel_last),
      .texel_sof       (texel_sof),
      .texel_eol       (texel_eol),
      .texel_eof       (texel_eof),
      .pixel_valid     (gold_pixel_valid),
      .pixel_ready     (pixel_ready),
      .pixel_data      (gold_pixel_data),
      .pixel_sof       (gold_pixel_sof),
      .pixel_eol       (gold_pixel_eol),
      .pixel_eof       (gold_pixel_eof),
      .filter_idle     (gold_filter_idle)
  );

  // MUTANT
  atw_ldc_filter_mutant gate (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_error_colour(cfg_error_colour),
      .flush           (flush),
      .texel_valid     (texel_valid),
      .texel_ready     (gate_texel_ready),
      .texel_quad      (texel_quad),
      .texel_fx        (texel_fx),
      .texel_fy        (texel_fy),
      .texel_channels  (texel_channels),
      .texel_inside    (texel_inside),
      .texel_poison    (texel_poison),
      .texel_last      (texel_last),
      .texel_sof       (texel_sof),
      .texel_eol       (texel_eol),
      .texel_eof       (texel_eof),
      .pixel_valid     (gate_pixel_valid),
      .pixel_ready     (pixel_ready),
      .pixel_data      (gate_pixel_data),
      .pixel_sof       (gate_pixel_sof),
      .pixel_eol       (gate_pixel_eol),
      .pixel_eof       (gate_pixel_eof),
      .filter_idle     (gate_filter_idle)
  );

  // START STATE
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  // FIRST CYCLE AFTER RESET
  reg after_reset_reg;

  always @(posedge clk) after_reset_reg <= !rst_n;

  // STATE CORRESPONDENCE
  // running_reg may differ only in the first cycle after reset.
  wire [CHANNELS-1:0] datapath_equal;

  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : gen_channel
      assign datapath_equal[channel] =
          (gold.gen_channel[channel].top_1_reg == gate.gen_channel[channel].top_1_reg) &&
          (gold.gen_channel[channel].bottom_1_reg == gate.gen_channel[channel].bottom_1_reg) &&
          (gold.gen_channel[channel].fy_weight_1_reg
           == gate.gen_channel[channel].fy_weight_1_reg) &&
          (gold.gen_channel[channel].fy_rest_1_reg == gate.gen_channel[channel].fy_rest_1_reg) &&
          (gold.gen_channel[channel].top_low_2_reg == gate.gen_channel[channel].top_low_2_reg) &&
          (gold.gen_channel[channel].top_high_2_reg == gate.gen_channel[channel].top_high_2_reg) &&
          (gold.gen_channel[channel].bottom_low_2_reg
           == gate.gen_channel[channel].bottom_low_2_reg) &&
          (gold.gen_channel[channel].bottom_high_2_reg
           == gate.gen_channel[channel].bottom_high_2_reg);
    end
  endgenerate

  wire running_equal = (gold.running_reg == gate.running_reg) || after_reset_reg;
  wire control_equal = (gold.valid_1_reg == gate.valid_1_reg) && (gold.valid_2_reg == gate.valid_2_reg) &&
      (gold.valid_3_reg == gate.valid_3_reg) && (gold.side_1_reg == gate.side_1_reg) &&
      (gold.side_2_reg == gate.side_2_reg) && (gold.side_3_reg == gate.side_3_reg) &&
      (gold.carried_1_reg == gate.carried_1_reg) && (gold.carried_2_reg == gate.carried_2_reg) &&
      (gold.carried_3_reg == gate.carried_3_reg) && (gold.blend_1_reg == gate.blend_1_reg) &&
      (gold.blend_2_reg == gate.blend_2_reg) && (gold.value_3_reg == gate.value_3_reg) &&
      (gold.partial_poison_reg == gate.partial_poison_reg) &&
      (gold.partial_valid_reg == gate.partial_valid_reg) &&
      (gold.partial_rgb_reg == gate.partial_rgb_reg);

  wire skid_equal = (gold.u_pixel_skid.s_ready_reg == gate.u_pixel_skid.s_ready_reg) &&
      (gold.u_pixel_skid.m_valid_reg == gate.u_pixel_skid.m_valid_reg) &&
      (gold.u_pixel_skid.skid_valid_reg == gate.u_pixel_skid.skid_valid_reg) &&
      (gold.u_pixel_skid.m_data_reg == gate.u_pixel_skid.m_data_reg) &&
      (gold.u_pixel_skid.skid_data_reg == gate.u_pixel_skid.skid_data_reg);

  wire state_equal = control_equal && (&datapath_equal) && skid_equal;

  // PROPERTIES
  always @* begin
    if (first_reg) begin
      assume (state_equal && (gold.running_reg == gate.running_reg));
    end

    // The register unit cannot request a flush in the first cycle after the unit reset.
    if (after_reset_reg) begin
      assume (!flush);
    end

    assert (state_equal);
    assert (running_equal);

    assert (gold_texel_ready == gate_texel_ready);
    assert (gold_pixel_valid == gate_pixel_valid);
    assert (gold_pixel_data == gate_pixel_data);
    assert (gold_pixel_sof == gate_pixel_sof);
    assert (gold_pixel_eol == gate_pixel_eol);
    assert (gold_pixel_eof == gate_pixel_eof);
    assert (gold_filter_idle == gate_filter_idle);
  end

endmodule
