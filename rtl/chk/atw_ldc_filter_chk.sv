// Bound checker for atw_ldc_filter handshakes, pixel assembly and flush.
`include "atw_ldc_defines.vh"

module atw_ldc_filter_chk (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic [                   `ATW_LDC_RGB_W-1:0] cfg_error_colour,
    input logic                                         flush,
    input logic                                         texel_valid,
    input logic                                         texel_ready,
    input logic [`ATW_LDC_CHANNELS*`ATW_LDC_QUAD_W-1:0] texel_quad,
    input logic [`ATW_LDC_CHANNELS*`ATW_LDC_FRAC_W-1:0] texel_fx,
    input logic [`ATW_LDC_CHANNELS*`ATW_LDC_FRAC_W-1:0] texel_fy,
    input logic [                `ATW_LDC_CHANNELS-1:0] texel_channels,
    input logic [                `ATW_LDC_CHANNELS-1:0] texel_inside,
    input logic                                         texel_poison,
    input logic                                         texel_last,
    input logic                                         texel_sof,
    input logic                                         texel_eol,
    input logic                                         texel_eof,
    input logic                                         pixel_valid,
    input logic                                         pixel_ready,
    input logic [                   `ATW_LDC_RGB_W-1:0] pixel_data,
    input logic                                         pixel_sof,
    input logic                                         pixel_eol,
    input logic                                         pixel_eof,
    input logic                                         filter_idle
);

  localparam int CHANNELS = `ATW_LDC_CHANNELS;
  localparam int DEPTH = 8;
  localparam int PIXELS_INSIDE = 5;  // three pipeline stages and the output buffer
  localparam int ENTRY_W = 3 + 1 + CHANNELS;  // flags, poison, outside channels
  localparam logic [CHANNELS-1:0] ALL_CHANNELS = '1;

  logic take;
  logic pop;

  assign take = texel_valid && texel_ready && !flush;
  assign pop  = pixel_valid && pixel_ready;

  // PIXEL ASSEMBLY
  logic [CHANNELS-1:0] seen_channels;
  logic [CHANNELS-1:0] seen_outside;
  logic seen_poison;
  logic [CHANNELS-1:0] entry_outside;

  assign entry_outside = texel_channels & ~texel_inside;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      seen_channels <= '0;
      seen_outside  <= '0;
      seen_poison   <= 1'b0;
    end else if (take) begin
      seen_channels <= texel_last ? '0 : seen_channels | texel_channels;
      seen_outside  <= texel_last ? '0 : seen_outside | entry_outside;
      seen_poison   <= !texel_last && (seen_poison || texel_poison);
    end
  end

  // SCOREBOARD
  logic [ENTRY_W-1:0] expected[DEPTH];
  int head;
  int tail;
  int count;
  logic [2:0] head_flags;
  logic head_poison;
  logic [CHANNELS-1:0] head_outside;
  logic [`ATW_LDC_RGB_W-1:0] outside_mask;

  assign {head_flags, head_poison, head_outside} = expected[head%DEPTH];

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      outside_mask[channel*8+:8] = {8{head_outside[channel]}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      head  <= 0;
      tail  <= 0;
      count <= 0;
    end else begin
      if (take && texel_last) begin
        expected[tail%DEPTH] <= {
          texel_sof, texel_eol, texel_eof, seen_poison || texel_poison, seen_outside | entry_outside
        };
        tail <= tail + 1;
      end
      if (pop) begin
        head <= head + 1;
      end
      count <= count + int'(take && texel_last) - int'(pop);
    end
  end

  // PREVIOUS CYCLE
  // Copies of the last sample
  localparam int TEXEL_W = CHANNELS * (`ATW_LDC_QUAD_W + 2 * `ATW_LDC_FRAC_W + 2) + 5;
  localparam int PIXEL_W = `ATW_LDC_RGB_W + 3;

  logic [TEXEL_W-1:0] texel_entry;
  logic [PIXEL_W-1:0] pixel_entry;

  assign texel_entry = {
    texel_quad,
    texel_fx,
    texel_fy,
    texel_channels,
    texel_inside,
    texel_poison,
    texel_last,
    texel_sof,
    texel_eol,
    texel_eof
  };
  assign pixel_entry = {pixel_data, pixel_sof, pixel_eol, pixel_eof};

  logic rst_n_reg;
  logic texel_wait_reg;
  logic pixel_wait_reg;
  logic [TEXEL_W-1:0] texel_entry_reg;
  logic [PIXEL_W-1:0] pixel_entry_reg;

  always_ff @(posedge clk) begin
    rst_n_reg       <= rst_n;
    texel_entry_reg <= texel_entry;
    pixel_entry_reg <= pixel_entry;
    if (!rst_n) begin
      texel_wait_reg <= 1'b0;
      pixel_wait_reg <= 1'b0;
    end else begin
      texel_wait_reg <= texel_valid && !texel_ready;
      pixel_wait_reg <= pixel_valid && !pixel_ready;
    end
  end

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !texel_ready && !pixel_valid && filter_idle)
  else $error("atw_ldc_filter: handshake active or not idle after reset");

  // HANDSHAKES
  a_texel_held :
  assert property (@(posedge clk) disable iff (!rst_n) texel_wait_reg |-> flush
      || (texel_valid && texel_entry == texel_entry_reg))
  else $error("atw_ldc_filter: texel entry dropped or changed before ready");

  a_pixel_held :
  assert property (@(posedge clk) disable iff (!rst_n) pixel_wait_reg |-> flush
      || (pixel_valid && pixel_entry == pixel_entry_reg))
  else $error("atw_ldc_filter: pixel dropped or changed before ready");

  a_flush_accepts :
  assert property (@(posedge clk) disable iff (!rst_n) flush && rst_n_reg |-> texel_ready)
  else $error("atw_ldc_filter: texel entry refused under flush");

  // SPLIT ENTRIES
  a_channels_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) take
      |-> (texel_channels != '0) && ((texel_channels & seen_channels) == '0))
  else $error("atw_ldc_filter: entry channels %b overlap %b", texel_channels, seen_channels);

  a_channels_cover :
  assert property (@(posedge clk) disable iff (!rst_n) take && texel_last
      |-> (texel_channels | seen_channels) == ALL_CHANNELS)
  else $error("atw_ldc_filter: pixel ends with channels %b", texel_channels | seen_channels);

  // PIXELS
  a_pixel_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != 0)
  else $error("atw_ldc_filter: pixel without a last texel entry");

  a_pixels_inside :
  assert property (@(posedge clk) disable iff (!rst_n) count <= PIXELS_INSIDE)
  else $error("atw_ldc_filter: %0d pixels inside", count);

  a_pixel_flags :
  assert property (@(posedge clk) disable iff (!rst_n) pop && (count != 0)
      |-> {pixel_sof, pixel_eol, pixel_eof} == head_flags)
  else
    $error(
        "atw_ldc_filter: pixel flags %b, expected %b", {pixel_sof, pixel_eol, pixel_eof}, head_flags
    );

  a_poison_colour :
  assert property (@(posedge clk) disable iff (!rst_n) pop && (count != 0) && head_poison
      |-> pixel_data == cfg_error_colour)
  else $error("atw_ldc_filter: poisoned pixel %h, error colour %h", pixel_data, cfg_error_colour);

  a_outside_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pop && (count != 0) && !head_poison
      |-> (pixel_data & outside_mask) == '0)
  else $error("atw_ldc_filter: outside channels of %h not zero", pixel_data);

  // IDLE
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) filter_idle |-> (count == 0) && (seen_channels == '0))
  else $error("atw_ldc_filter: idle with %0d pixels inside", count);

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> filter_idle)
  else $error("atw_ldc_filter: not idle one cycle into flush");

endmodule

bind atw_ldc_filter atw_ldc_filter_chk u_atw_ldc_filter_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_error_colour(cfg_error_colour),
    .flush           (flush),
    .texel_valid     (texel_valid),
    .texel_ready     (texel_ready),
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
    .pixel_valid     (pixel_valid),
    .pixel_ready     (pixel_ready),
    .pixel_data      (pixel_data),
    .pixel_sof       (pixel_sof),
    .pixel_eol       (pixel_eol),
    .pixel_eof       (pixel_eof),
    .filter_idle     (filter_idle)
);
