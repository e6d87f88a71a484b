// Equivalence miter of atw_ldc_cache_tag and its l18 mutant.
`include "atw_ldc_defines.vh"

module l18_miter #(
    parameter MAX_READ_BURSTS = 8,
    parameter CACHE_ROWS      = 8,
    parameter FILL_ID_W       = $clog2(MAX_READ_BURSTS),    // derived
    parameter INDEX_W         = $clog2(CACHE_ROWS) - 1 + 6  // derived
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire dir_clear,
    input wire s_entry_valid,
    input wire [`ATW_LDC_CHANNELS-1:0] s_entry_channels,
    input wire s_entry_last,
    input wire s_entry_sof,
    input wire s_entry_eol,
    input wire s_entry_eof,
    input wire s_entry_poison,
    input wire [`ATW_LDC_CHANNELS-1:0] s_entry_inside,
    input wire [`ATW_LDC_CHANNELS*`ATW_LDC_FRAC_W-1:0] s_entry_fx,
    input wire [`ATW_LDC_CHANNELS*`ATW_LDC_FRAC_W-1:0] s_entry_fy,
    input wire [`ATW_LDC_CHANNELS*4-1:0] s_entry_x0_offset,
    input wire [`ATW_LDC_CHANNELS*4-1:0] s_entry_x1_offset,
    input wire [`ATW_LDC_CHANNELS-1:0] s_entry_row_bit,
    input wire [`ATW_LDC_CHANNELS-1:0] s_entry_column_bit,
    input wire [`ATW_LDC_CHANNELS-1:0] s_entry_x_span,
    input wire [`ATW_LDC_CHANNELS-1:0] s_entry_y_span,
    input wire [`ATW_LDC_CHANNELS*4-1:0] s_entry_used,
    input wire [`ATW_LDC_CHANNELS*4-1:0] s_entry_owner,
    input wire [`ATW_LDC_CHANNELS*4*`ATW_LDC_LINE_ROW_W-1:0] s_entry_row,
    input wire [`ATW_LDC_CHANNELS*4*`ATW_LDC_LINE_COLUMN_W-1:0] s_entry_column,
    input wire [FILL_ID_W:0] free_count,
    input wire [`ATW_LDC_CHANNELS*4*FILL_ID_W-1:0] free_candidate,
    input wire fill_req_ready,
    input wire m_entry_ready
);

  localparam BANKS = 4;
  localparam RING = 1 << FILL_ID_W;

  // ORIGINAL OUTPUTS
  wire gold_s_entry_ready;
  wire [`ATW_LDC_CHANNELS*4-1:0] gold_alloc_mask;
  wire [`ATW_LDC_CHANNELS*4*FILL_ID_W-1:0] gold_alloc_id;
  wire [FILL_ID_W:0] gold_alloc_count;
  wire gold_fill_req_valid;
  wire [FILL_ID_W-1:0] gold_fill_req_id;
  wire [`ATW_LDC_LINE_ROW_W-1:0] gold_fill_req_row;
  wire [`ATW_LDC_LINE_COLUMN_W-1:0] gold_fill_req_column;
  wire gold_m_entry_valid;
  wire [`ATW_LDC_CHANNELS-1:0] gold_m_entry_channels;
  wire gold_m_entry_last;
  wire gold_m_entry_sof;
  wire gold_m_entry_eol;
  wire gold_m_entry_eof;
  wire gold_m_entry_poison;
  wire [`ATW_LDC_CHANNELS-1:0] gold_m_entry_inside;
  wire [`ATW_LDC_CHANNELS*`ATW_LDC_FRAC_W-1:0] gold_m_entry_fx;
  wire [`ATW_LDC_CHANNELS*`ATW_LDC_FRAC_W-1:0] gold_m_entry_fy;
  wire [`ATW_LDC_CHANNELS*4-1:0] gold_m_entry_x0_offset;
  wire [`ATW_LDC_CHANNELS*4-1:0] gold_m_entry_x1_offset;
  wire [`ATW_LDC_CHANNELS-1:0] gold_m_entry_row_bit;
  wire [`ATW_LDC_CHANNELS-1:0] gold_m_entry_column_bit;
  wire [`ATW_LDC_CHANNELS-1:0] gold_m_entry_x_span;
  wire [`ATW_LDC_CHANNELS-1:0] gold_m_entry_y_span;
  wire [`ATW_LDC_CHANNELS*4-1:0] gold_m_entry_used;
  wire [`ATW_LDC_CHANNELS*4*INDEX_W-1:0] gold_m_entry_index;
  wire [`ATW_LDC_CHANNELS*4-1:0] gold_m_entry_miss;
  wire [`ATW_LDC_CHANNELS*4*FILL_ID_W-1:0] gold_m_entry_fill_id;
  wire gold_empty;

  // MUTANT OUTPUTS
  wire gate_s_entry_ready;
  wire [`ATW_LDC_CHANNELS*4-1:0] gate_alloc_mask;
  wire [`ATW_LDC_CHANNELS*4*FILL_ID_W-1:0] gate_alloc_id;
  wire [FILL_ID_W:0] gate_alloc_count;
  wire gate_fill_req_valid;
  wire [FILL_ID_W-1:0] gate_fill_req_id;
  wire [`ATW_LDC_LINE_ROW_W-1:0] gate_fill_req_row;
  wire [`ATW_LDC_LINE_COLUMN_W-1:0] gate_fill_req_column;
  wire gate_m_entry_valid;
  wire [`ATW_LDC_CHANNELS-1:0] gate_m_entry_channels;
  wire gate_m_entry_last;
  wire gate_m_entry_sof;
  wire gate_m_entry_eol;
  wire gate_m_entry_eof;
  wire gate_m_entry_poison;
  wire [`ATW_LDC_CHANNELS-1:0] gate_m_entry_inside;
  wire [`ATW_LDC_CHANNELS*`ATW_LDC_FRAC_W-1:0] gate_m_entry_fx;
  wire [`ATW_LDC_CHANNELS*`ATW_LDC_FRAC_W-1:0] gate_m_entry_fy;
  wire [`ATW_LDC_CHANNELS*4-1:0] gate_m_entry_x0_offset;
  wire [`ATW_LDC_CHANNELS*4-1:0] gate_m_entry_x1_offset;
  wire [`ATW_LDC_CHANNELS-1:0] gate_m_entry_row_bit;
  wire [`ATW_LDC_CHANNELS-1:0] gate_m_entry_column_bit;
  wire [`ATW_LDC_CHANNELS-1:0] gate_m_entry_x_span;
  wire [`ATW_LDC_CHANNELS-1:0] gate_m_entry_y_span;
  wire [`ATW_LDC_CHANNELS*4-1:0] gate_m_entry_used;
  wire [`ATW_LDC_CHANNELS*4*INDEX_W-1:0] gate_m_entry_index;
  wire [`ATW_LDC_CHANNELS*4-1:0] gate_m_entry_miss;
  wire [`ATW_LDC_CHANNELS*4*FILL_ID_W-1:0] gate_m_entry_fill_id;
  wire gate_empty;

  // ORIGINAL
  atw_ldc_cache_tag #(
      .MAX_READ_BURSTS(MAX_READ_BURSTS),
      .CACHE_ROWS     (CACHE_ROWS)
  ) gold (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .dir_clear(dir_clear),
      .s_entry_valid(s_entry_valid),
      .s_entry_ready(gold_s_entry_ready),
      .s_entry_channels(s_entry_channels),
      .s_entry_last(s_entry_last),
      .s_entry_sof(s_entry_sof),
      .s_entry_eol(s_entry_eol),
      .s_entry_eof(s_entry_eof),
      .s_entry_poison(s_entry_poison),
      .s_entry_inside(s_entry_inside),
      .s_entry_fx(s_entry_fx),
      .s_entry_fy(s_entry_fy),
      .s_entry_x0_offset(s_entry_x0_offset),
      .s_entry_x1_offset(s_entry_x1_offset),
      .s_entry_row_bit(s_entry_row_bit),
      .s_entry_column_bit(s_entry_column_bit),
      .s_entry_x_span(s_entry_x_span),
      .s_entry_y_span(s_entry_y_span),
      .s_entry_used(s_entry_used),
      .s_entry_owner(s_entry_owner),
      .s_entry_row(s_entry_row),
      .s_entry_column(s_entry_column),
      .free_count(free_count),
      .free_candidate(free_candidate),
      .alloc_mask(gold_alloc_mask),
      .alloc_id(gold_alloc_id),
      .alloc_count(gold_alloc_count),
      .fill_req_valid(gold_fill_req_valid),
      .fill_req_ready(fill_req_ready),
      .fill_req_id(gold_fill_req_id),
      .fill_req_row(gold_fill_req_row),
      .fill_req_column(gold_fill_req_column),
      .m_entry_valid(gold_m_entry_valid),
      .m_entry_ready(m_entry_ready),
      .m_entry_channels(gold_m_entry_channels),
      .m_entry_last(gold_m_entry_last),
      .m_entry_sof(gold_m_entry_sof),
      .m_entry_eol(gold_m_entry_eol),
      .m_entry_eof(gold_m_entry_eof),
      .m_entry_poison(gold_m_entry_poison),
      .m_entry_inside(gold_m_entry_inside),
      .m_entry_fx(gold_m_entry_fx),
      .m_entry_fy(gold_m_entry_fy),
      .m_entry_x0_offset(gold_m_entry_x0_offset),
      .m_entry_x1_offset(gold_m_entry_x1_offset),
      .m_entry_row_bit(gold_m_entry_row_bit),
      .m_entry_column_bit(gold_m_entry_column_bit),
      .m_entry_x_span(gold_m_entry_x_span),
      .m_entry_y_span(gold_m_entry_y_span),
      .m_entry_used(gold_m_entry_used),
      .m_entry_index(gold_m_entry_index),
      .m_entry_miss(gold_m_entry_miss),
      .m_entry_fill_id(gold_m_entry_fill_id),
      .empty(gold_empty)
  );

  // MUTANT
  atw_ldc_cache_tag_mutant #(
      .MAX_READ_BURSTS(MAX_READ_BURSTS),
      .CACHE_ROWS     (CACHE_ROWS)
  ) gate (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .dir_clear(dir_clear),
      .s_entry_valid(s_entry_valid),
      .s_entry_ready(gate_s_entry_ready),
      .s_entry_channels(s_entry_channels),
      .s_entry_last(s_entry_last),
      .s_entry_sof(s_entry_sof),
      .s_entry_eol(s_entry_eol),
      .s_entry_eof(s_entry_eof),
      .s_entry_poison(s_entry_poison),
      .s_entry_inside(s_entry_inside),
      .s_entry_fx(s_entry_fx),
      .s_entry_fy(s_entry_fy),
      .s_entry_x0_offset(s_entry_x0_offset),
      .s_entry_x1_offset(s_entry_x1_offset),
      .s_entry_row_bit(s_entry_row_bit),
      .s_entry_column_bit(s_entry_column_bit),
      .s_entry_x_span(s_entry_x_span),
      .s_entry_y_span(s_entry_y_span),
      .s_entry_used(s_entry_used),
      .s_entry_owner(s_entry_owner),
      .s_entry_row(s_entry_row),
      .s_entry_column(s_entry_column),
      .free_count(free_count),
      .free_candidate(free_candidate),
      .alloc_mask(gate_alloc_mask),
      .alloc_id(gate_alloc_id),
      .alloc_count(gate_alloc_count),
      .fill_req_valid(gate_fill_req_valid),
      .fill_req_ready(fill_req_ready),
      .fill_req_id(gate_fill_req_id),
      .fill_req_row(gate_fill_req_row),
      .fill_req_column(gate_fill_req_column),
      .m_entry_valid(gate_m_entry_valid),
      .m_entry_ready(m_entry_ready),
      .m_entry_channels(gate_m_entry_channels),
      .m_entry_last(gate_m_entry_last),
      .m_entry_sof(gate_m_entry_sof),
      .m_entry_eol(gate_m_entry_eol),
      .m_entry_eof(gate_m_entry_eof),
      .m_entry_poison(gate_m_entry_poison),
      .m_entry_inside(gate_m_entry_inside),
      .m_entry_fx(gate_m_entry_fx),
      .m_entry_fy(gate_m_entry_fy),
      .m_entry_x0_offset(gate_m_entry_x0_offset),
      .m_entry_x1_offset(gate_m_entry_x1_offset),
      .m_entry_row_bit(gate_m_entry_row_bit),
      .m_entry_column_bit(gate_m_entry_column_bit),
      .m_entry_x_span(gate_m_entry_x_span),
      .m_entry_y_span(gate_m_entry_y_span),
      .m_entry_used(gate_m_entry_used),
      .m_entry_index(gate_m_entry_index),
      .m_entry_miss(gate_m_entry_miss),
      .m_entry_fill_id(gate_m_entry_fill_id),
      .empty(gate_empty)
  );

  // START STATE
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  // STATE CORRESPONDENCE
  wire [ RING-1:0] ring_equal;
  wire [BANKS-1:0] dir_inputs_equal;
  wire [BANKS-1:0] dir_outputs_equal;

  genvar slot;
  genvar bank;
  generate
    for (slot = 0; slot < RING; slot = slot + 1) begin : gen_slot
      assign ring_equal[slot] = (gold.request_ring_reg[slot] == gate.request_ring_reg[slot]);
    end

    // DIRECTORY CUTS
    // The directory banks are the same module in both copies. Their outputs are free, and
    // equal in both as long as their inputs are, which is asserted below.
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : gen_bank
      assign dir_inputs_equal[bank] = (gold.gen_bank[bank].u_dir.rst_n == gate.gen_bank[bank].u_dir.rst_n) &&
          (gold.gen_bank[bank].u_dir.clear == gate.gen_bank[bank].u_dir.clear) &&
          (gold.gen_bank[bank].u_dir.write_enable == gate.gen_bank[bank].u_dir.write_enable) &&
          (gold.gen_bank[bank].u_dir.write_index == gate.gen_bank[bank].u_dir.write_index) &&
          (gold.gen_bank[bank].u_dir.write_tag == gate.gen_bank[bank].u_dir.write_tag) &&
          (gold.gen_bank[bank].u_dir.read_index == gate.gen_bank[bank].u_dir.read_index);
      assign dir_outputs_equal[bank] = (gold.gen_bank[bank].u_dir.read_valid == gate.gen_bank[bank].u_dir.read_valid) &&
          (gold.gen_bank[bank].u_dir.read_tag == gate.gen_bank[bank].u_dir.read_tag);
    end
  endgenerate

  wire registers_equal = (gold.a_valid_reg == gate.a_valid_reg) &&
      (gold.c_whole_count_reg == gate.c_whole_count_reg) &&
      (gold.c_first_count_reg == gate.c_first_count_reg) &&
      (gold.c_whole_alloc_reg == gate.c_whole_alloc_reg) &&
      (gold.c_first_alloc_reg == gate.c_first_alloc_reg) &&
      (gold.c_single_reg == gate.c_single_reg) &&
      (gold.dir_write_reg == gate.dir_write_reg) &&
      (gold.dir_index_reg == gate.dir_index_reg) &&
      (gold.dir_tag_reg == gate.dir_tag_reg) &&
      (gold.write_fire_reg == gate.write_fire_reg) &&
      (gold.write_request_reg == gate.write_request_reg) &&
      (gold.write_tail_reg == gate.write_tail_reg) &&
      (gold.write_start_reg == gate.write_start_reg) &&
      (gold.b_valid_reg == gate.b_valid_reg) &&
      (gold.c_valid_reg == gate.c_valid_reg) &&
      (gold.a_payload_reg == gate.a_payload_reg) &&
      (gold.a_owner_reg == gate.a_owner_reg) &&
      (gold.a_row_reg == gate.a_row_reg) &&
      (gold.a_column_reg == gate.a_column_reg) &&
      (gold.b_payload_reg == gate.b_payload_reg) &&
      (gold.b_owner_reg == gate.b_owner_reg) &&
      (gold.b_row_reg == gate.b_row_reg) &&
      (gold.b_column_reg == gate.b_column_reg) &&
      (gold.b_stored_valid_reg == gate.b_stored_valid_reg) &&
      (gold.b_stored_tag_reg == gate.b_stored_tag_reg) &&
      (gold.c_payload_reg == gate.c_payload_reg) &&
      (gold.c_row_reg == gate.c_row_reg) &&
      (gold.c_column_reg == gate.c_column_reg) &&
      (gold.c_miss_reg == gate.c_miss_reg) &&
      (gold.c_miss_count_reg == gate.c_miss_count_reg) &&
      (gold.c_remaining_reg == gate.c_remaining_reg) &&
      (gold.c_split_reg == gate.c_split_reg) &&
      (gold.request_head_reg == gate.request_head_reg) &&
      (gold.request_tail_reg == gate.request_tail_reg) &&
      (gold.request_count_reg == gate.request_count_reg) &&
      (gold.request_valid_reg == gate.request_valid_reg) &&
      (gold.request_reg == gate.request_reg);

  wire state_equal = registers_equal && (&ring_equal);

  // PROPERTIES
  always @* begin
    if (first_reg) begin
      assume (state_equal);
    end
    assume (&dir_outputs_equal);

    assert (state_equal);
    assert (&dir_inputs_equal);

    assert (gold_s_entry_ready == gate_s_entry_ready);
    assert (gold_alloc_mask == gate_alloc_mask);
    assert (gold_alloc_id == gate_alloc_id);
    assert (gold_alloc_count == gate_alloc_count);
    assert (gold_fill_req_valid == gate_fill_req_valid);
    assert (gold_fill_req_id == gate_fill_req_id);
    assert (gold_fill_req_row == gate_fill_req_row);
    assert (gold_fill_req_column == gate_fill_req_column);
    assert (gold_m_entry_valid == gate_m_entry_valid);
    assert (gold_m_entry_channels == gate_m_entry_channels);
    assert (gold_m_entry_last == gate_m_entry_last);
    assert (gold_m_entry_sof == gate_m_entry_sof);
    assert (gold_m_entry_eol == gate_m_entry_eol);
    assert (gold_m_entry_eof == gate_m_entry_eof);
    assert (gold_m_entry_poison == gate_m_entry_poison);
    assert (gold_m_entry_inside == gate_m_entry_inside);
    assert (gold_m_entry_fx == gate_m_entry_fx);
    assert (gold_m_entry_fy == gate_m_entry_fy);
    assert (gold_m_entry_x0_offset == gate_m_entry_x0_offset);
    assert (gold_m_entry_x1_offset == gate_m_entry_x1_offset);
    assert (gold_m_entry_row_bit == gate_m_entry_row_bit);
    assert (gold_m_entry_column_bit == gate_m_entry_column_bit);
    assert (gold_m_entry_x_span == gate_m_entry_x_span);
    assert (gold_m_entry_y_span == gate_m_entry_y_span);
    assert (gold_m_entry_used == gate_m_entry_used);
    assert (gold_m_entry_index == gate_m_entry_index);
    assert (gold_m_entry_miss == gate_m_entry_miss);
    assert (gold_m_entry_fill_id == gate_m_entry_fill_id);
    assert (gold_empty == gate_empty);
  end

endmodule
