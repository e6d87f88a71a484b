// Lens corrector cache tag stage: directory lookup with bypass, miss allocation, fill requests and entry split.
`include "atw_ldc_defines.vh"

module atw_ldc_cache_tag #(
    parameter MAX_READ_BURSTS = 32,
    parameter CACHE_ROWS      = 16,
    parameter FILL_ID_W       = $clog2(MAX_READ_BURSTS),    // derived
    parameter INDEX_W         = $clog2(CACHE_ROWS) - 1 + 6  // derived
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire dir_clear,

    // Entries from the front
    input  wire                                                  s_entry_valid,
    output wire                                                  s_entry_ready,
    input  wire [                         `ATW_LDC_CHANNELS-1:0] s_entry_channels,
    input  wire                                                  s_entry_last,
    input  wire                                                  s_entry_sof,
    input  wire                                                  s_entry_eol,
    input  wire                                                  s_entry_eof,
    input  wire                                                  s_entry_poison,
    input  wire [                         `ATW_LDC_CHANNELS-1:0] s_entry_inside,
    input  wire [         `ATW_LDC_CHANNELS*`ATW_LDC_FRAC_W-1:0] s_entry_fx,
    input  wire [         `ATW_LDC_CHANNELS*`ATW_LDC_FRAC_W-1:0] s_entry_fy,
    input  wire [                       `ATW_LDC_CHANNELS*4-1:0] s_entry_x0_offset,
    input  wire [                       `ATW_LDC_CHANNELS*4-1:0] s_entry_x1_offset,
    input  wire [                         `ATW_LDC_CHANNELS-1:0] s_entry_row_bit,
    input  wire [                         `ATW_LDC_CHANNELS-1:0] s_entry_column_bit,
    input  wire [                         `ATW_LDC_CHANNELS-1:0] s_entry_x_span,
    input  wire [                         `ATW_LDC_CHANNELS-1:0] s_entry_y_span,
    input  wire [                       `ATW_LDC_CHANNELS*4-1:0] s_entry_used,
    input  wire [                       `ATW_LDC_CHANNELS*4-1:0] s_entry_owner,
    input  wire [   `ATW_LDC_CHANNELS*4*`ATW_LDC_LINE_ROW_W-1:0] s_entry_row,
    input  wire [`ATW_LDC_CHANNELS*4*`ATW_LDC_LINE_COLUMN_W-1:0] s_entry_column,

    // Free fill entries
    input wire [                      FILL_ID_W:0] free_count,
    input wire [`ATW_LDC_CHANNELS*4*FILL_ID_W-1:0] free_candidate, // by rank

    // Allocations
    output wire [          `ATW_LDC_CHANNELS*4-1:0] alloc_mask,
    output wire [`ATW_LDC_CHANNELS*4*FILL_ID_W-1:0] alloc_id,
    output wire [                      FILL_ID_W:0] alloc_count,

    // Fill requests toward fetch
    output wire                              fill_req_valid,
    input  wire                              fill_req_ready,
    output wire [             FILL_ID_W-1:0] fill_req_id,
    output wire [   `ATW_LDC_LINE_ROW_W-1:0] fill_req_row,
    output wire [`ATW_LDC_LINE_COLUMN_W-1:0] fill_req_column,

    // Entries toward the request queue
    output wire                                         m_entry_valid,
    input  wire                                         m_entry_ready,
    output wire [                `ATW_LDC_CHANNELS-1:0] m_entry_channels,
    output wire                                         m_entry_last,
    output wire                                         m_entry_sof,
    output wire                                         m_entry_eol,
    output wire                                         m_entry_eof,
    output wire                                         m_entry_poison,
    output wire [                `ATW_LDC_CHANNELS-1:0] m_entry_inside,
    output wire [`ATW_LDC_CHANNELS*`ATW_LDC_FRAC_W-1:0] m_entry_fx,
    output wire [`ATW_LDC_CHANNELS*`ATW_LDC_FRAC_W-1:0] m_entry_fy,
    output wire [              `ATW_LDC_CHANNELS*4-1:0] m_entry_x0_offset,
    output wire [              `ATW_LDC_CHANNELS*4-1:0] m_entry_x1_offset,
    output wire [                `ATW_LDC_CHANNELS-1:0] m_entry_row_bit,
    output wire [                `ATW_LDC_CHANNELS-1:0] m_entry_column_bit,
    output wire [                `ATW_LDC_CHANNELS-1:0] m_entry_x_span,
    output wire [                `ATW_LDC_CHANNELS-1:0] m_entry_y_span,
    output wire [              `ATW_LDC_CHANNELS*4-1:0] m_entry_used,
    output wire [      `ATW_LDC_CHANNELS*4*INDEX_W-1:0] m_entry_index,
    output wire [              `ATW_LDC_CHANNELS*4-1:0] m_entry_miss,
    output wire [    `ATW_LDC_CHANNELS*4*FILL_ID_W-1:0] m_entry_fill_id,

    output wire empty
);

  localparam CHANNELS = `ATW_LDC_CHANNELS;
  localparam FRAC_W = `ATW_LDC_FRAC_W;
  localparam ROW_W = `ATW_LDC_LINE_ROW_W;
  localparam COLUMN_W = `ATW_LDC_LINE_COLUMN_W;
  localparam ROW_LOW_W = $clog2(CACHE_ROWS);
  localparam TAG_W = ROW_W - ROW_LOW_W;
  localparam ENTRIES = 1 << INDEX_W;
  localparam BANKS = 4;
  localparam POSITIONS = CHANNELS * BANKS;
  localparam COUNT_W = FILL_ID_W + 1;
  localparam RING = 1 << FILL_ID_W;
  localparam LINE_W = ROW_W + COLUMN_W;
  localparam REQUEST_W = FILL_ID_W + LINE_W;
  localparam RANK_W = COUNT_W;
  localparam WIDE_W = 8;
  localparam MISSES_W = 4;  // misses of one entry, 0 to 12

  // PAYLOAD LAYOUT
  // Fields that ride through the stages unchanged.
  localparam P_USED = 0;
  localparam P_Y_SPAN = P_USED + POSITIONS;
  localparam P_X_SPAN = P_Y_SPAN + CHANNELS;
  localparam P_COLUMN_BIT = P_X_SPAN + CHANNELS;
  localparam P_ROW_BIT = P_COLUMN_BIT + CHANNELS;
  localparam P_X1_OFFSET = P_ROW_BIT + CHANNELS;
  localparam P_X0_OFFSET = P_X1_OFFSET + CHANNELS * 4;
  localparam P_FY = P_X0_OFFSET + CHANNELS * 4;
  localparam P_FX = P_FY + CHANNELS * FRAC_W;
  localparam P_INSIDE = P_FX + CHANNELS * FRAC_W;
  localparam P_POISON = P_INSIDE + CHANNELS;
  localparam P_EOF = P_POISON + 1;
  localparam P_EOL = P_EOF + 1;
  localparam P_SOF = P_EOL + 1;
  localparam P_LAST = P_SOF + 1;
  localparam P_CHANNELS = P_LAST + 1;
  localparam PAYLOAD_W = P_CHANNELS + CHANNELS;

  // PIPELINE CONTROL
  reg  a_valid_reg;
  reg  b_valid_reg;
  reg  c_valid_reg;
  wire c_done;
  wire c_free = !c_valid_reg || c_done;
  wire b_free = !b_valid_reg || c_free;
  wire a_free = !a_valid_reg || b_free;
  wire a_move = a_valid_reg && b_free;
  wire b_move = b_valid_reg && c_free;

  assign s_entry_ready = a_free;

  // STAGE A
  reg [         PAYLOAD_W-1:0] a_payload_reg;
  reg [         POSITIONS-1:0] a_owner_reg;
  reg [   POSITIONS*ROW_W-1:0] a_row_reg;
  reg [POSITIONS*COLUMN_W-1:0] a_column_reg;

  always @(posedge clk) begin
    if (s_entry_valid && a_free) begin
      a_payload_reg <= {
        s_entry_channels,
        s_entry_last,
        s_entry_sof,
        s_entry_eol,
        s_entry_eof,
        s_entry_poison,
        s_entry_inside,
        s_entry_fx,
        s_entry_fy,
        s_entry_x0_offset,
        s_entry_x1_offset,
        s_entry_row_bit,
        s_entry_column_bit,
        s_entry_x_span,
        s_entry_y_span,
        s_entry_used
      };
      a_owner_reg <= s_entry_owner;
      a_row_reg <= s_entry_row;
      a_column_reg <= s_entry_column;
    end
  end

  // STAGE B AND C REGISTERS
  reg     [         PAYLOAD_W-1:0] b_payload_reg;
  reg     [         POSITIONS-1:0] b_owner_reg;
  reg     [   POSITIONS*ROW_W-1:0] b_row_reg;
  reg     [POSITIONS*COLUMN_W-1:0] b_column_reg;
  reg     [         POSITIONS-1:0] b_stored_valid_reg;
  reg     [   POSITIONS*TAG_W-1:0] b_stored_tag_reg;
  reg     [         PAYLOAD_W-1:0] c_payload_reg;
  reg     [   POSITIONS*ROW_W-1:0] c_row_reg;
  reg     [POSITIONS*COLUMN_W-1:0] c_column_reg;
  reg     [         POSITIONS-1:0] c_miss_reg;  // owned and not hit
  reg     [        CHANNELS*3-1:0] c_miss_count_reg;  // owned misses per channel, 0 to 4
  reg     [          CHANNELS-1:0] c_remaining_reg;
  reg     [          MISSES_W-1:0] c_whole_count_reg;  // owned misses of the channels left
  reg     [                   2:0] c_first_count_reg;  // owned misses of the lowest channel left
  reg     [         POSITIONS-1:0] c_whole_alloc_reg;  // misses of the channels left
  reg     [         POSITIONS-1:0] c_first_alloc_reg;  // misses of the lowest channel left
  reg                              c_single_reg;  // at most one channel left

  // SLOT OF EACH LINE
  // Index {row[ROW_LOW_W-1:1], column[6:1]} within bank {row[0], column[0]}, tag row / CACHE_ROWS.
  reg     [ POSITIONS*INDEX_W-1:0] a_index;
  reg     [ POSITIONS*INDEX_W-1:0] b_index;
  reg     [ POSITIONS*INDEX_W-1:0] c_index;
  reg     [   POSITIONS*TAG_W-1:0] b_tag;
  reg     [   POSITIONS*TAG_W-1:0] c_tag;
  integer                          position;

  always @(*) begin
    for (position = 0; position < POSITIONS; position = position + 1) begin
      a_index[position*INDEX_W+:INDEX_W] = {
        a_row_reg[position*ROW_W+1+:ROW_LOW_W-1], a_column_reg[position*COLUMN_W+1+:COLUMN_W-1]
      };
      b_index[position*INDEX_W+:INDEX_W] = {
        b_row_reg[position*ROW_W+1+:ROW_LOW_W-1], b_column_reg[position*COLUMN_W+1+:COLUMN_W-1]
      };
      c_index[position*INDEX_W+:INDEX_W] = {
        c_row_reg[position*ROW_W+1+:ROW_LOW_W-1], c_column_reg[position*COLUMN_W+1+:COLUMN_W-1]
      };
      b_tag[position*TAG_W+:TAG_W] = b_row_reg[position*ROW_W+ROW_LOW_W+:TAG_W];
      c_tag[position*TAG_W+:TAG_W] = c_row_reg[position*ROW_W+ROW_LOW_W+:TAG_W];
    end
  end

  // ALLOCATION
  // The entry goes out whole when the free entries cover its misses. Otherwise it goes channel
  // by channel, lowest first, so no entry waits for fills that only its own commit could free.
  // The miss counts, allocation masks and the single-channel flag come from registers, which
  // keeps their logic off the compares and the directory writes.
  wire [CHANNELS-1:0] c_first = c_remaining_reg & (~c_remaining_reg + 1'b1);
  wire c_single = c_single_reg;
  wire [WIDE_W-1:0] whole_count = {{(WIDE_W - MISSES_W) {1'b0}}, c_whole_count_reg};
  wire [WIDE_W-1:0] first_count = {5'd0, c_first_count_reg};
  wire [WIDE_W-1:0] free_wide = {{(WIDE_W - COUNT_W) {1'b0}}, free_count};
  reg c_split_reg;
  wire enough_whole = (whole_count <= free_wide) && !c_split_reg;
  wire enough_first = first_count <= free_wide;
  wire c_ready = c_valid_reg && !flush && (enough_whole || enough_first);
  wire c_fire = c_ready && m_entry_ready;
  wire [CHANNELS-1:0] fire_channels = enough_whole ? c_remaining_reg : c_first;
  wire c_final = enough_whole || c_single;
  wire [RANK_W-1:0] fire_count = enough_whole ? whole_count[RANK_W-1:0] : first_count[RANK_W-1:0];

  assign c_done = c_fire && c_final;

  // RANKS
  // The first channel is the lowest one left, so its misses take the same ranks, fill entries
  // and request slots whether it goes alone or with the rest. Only the allocation mask and the
  // count depend on the free-entry compare, which keeps that compare off the rank adders.
  wire    [       POSITIONS-1:0] whole_alloc = c_whole_alloc_reg;
  wire    [       POSITIONS-1:0] first_alloc = c_first_alloc_reg;
  reg     [POSITIONS*RANK_W-1:0] c_rank;
  reg     [          RANK_W-1:0] channel_offset;
  reg     [          RANK_W-1:0] channel_rank;
  integer                        lane;

  always @(*) begin
    channel_offset = {RANK_W{1'b0}};
    for (lane = 0; lane < CHANNELS; lane = lane + 1) begin
      channel_rank = {RANK_W{1'b0}};
      for (position = lane * BANKS; position < (lane + 1) * BANKS; position = position + 1) begin
        c_rank[position*RANK_W+:RANK_W] = channel_offset + channel_rank;
        channel_rank = channel_rank + {{(RANK_W - 1) {1'b0}}, c_miss_reg[position]};
      end
      if (c_remaining_reg[lane]) begin
        channel_offset = channel_offset + {{(RANK_W - 3) {1'b0}}, c_miss_count_reg[lane*3+:3]};
      end
    end
  end

  reg     [          POSITIONS-1:0] c_alloc;
  reg     [          POSITIONS-1:0] c_write;
  reg     [POSITIONS*FILL_ID_W-1:0] c_fill_id;
  reg     [          POSITIONS-1:0] fire_used;
  integer                           candidate;

  always @(*) begin
    for (position = 0; position < POSITIONS; position = position + 1) begin
      c_fill_id[position*FILL_ID_W+:FILL_ID_W] = {FILL_ID_W{1'b0}};
      for (candidate = 0; candidate < POSITIONS; candidate = candidate + 1) begin
        if (c_rank[position*RANK_W+:RANK_W] == candidate[RANK_W-1:0]) begin
          c_fill_id[position*FILL_ID_W+:FILL_ID_W] = free_candidate[candidate*FILL_ID_W+:FILL_ID_W];
        end
      end
      c_alloc[position]   = enough_whole ? whole_alloc[position] : first_alloc[position];
      c_write[position]   = c_fire && c_alloc[position];
      fire_used[position] = c_payload_reg[P_USED+position] && fire_channels[position/BANKS];
    end
  end

  assign alloc_mask  = c_write;
  assign alloc_id    = c_fill_id;
  assign alloc_count = c_fire ? fire_count : {RANK_W{1'b0}};

  // DIRECTORY WRITE
  // Stage C's writes reach the directory from registers one cycle later, away from the fire
  // logic. Stage A's read takes a write still waiting there through the bypass. A clear in the
  // cycle the write lands drops it, because the clear would have come after it.
  reg [POSITIONS-1:0] dir_write_reg;
  reg [POSITIONS*INDEX_W-1:0] dir_index_reg;
  reg [POSITIONS*TAG_W-1:0] dir_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dir_write_reg <= {POSITIONS{1'b0}};
    end else begin
      dir_write_reg <= c_write;
    end
  end

  always @(posedge clk) begin
    dir_index_reg <= c_index;
    dir_tag_reg   <= c_tag;
  end

  // DIRECTORY
  wire [POSITIONS-1:0] a_read_valid;
  wire [POSITIONS*TAG_W-1:0] a_read_tag;

  genvar bank;
  genvar port;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : gen_bank
      wire [CHANNELS-1:0] write_enable;
      wire [CHANNELS*INDEX_W-1:0] write_index;
      wire [CHANNELS*TAG_W-1:0] write_tag;
      wire [CHANNELS*INDEX_W-1:0] read_index;
      wire [CHANNELS-1:0] read_valid;
      wire [CHANNELS*TAG_W-1:0] read_tag;

      for (port = 0; port < CHANNELS; port = port + 1) begin : gen_port
        assign write_enable[port] = dir_write_reg[port*BANKS+bank] && !dir_clear;
        assign write_index[port*INDEX_W+:INDEX_W] =
            dir_index_reg[(port*BANKS+bank)*INDEX_W+:INDEX_W];
        assign write_tag[port*TAG_W+:TAG_W] = dir_tag_reg[(port*BANKS+bank)*TAG_W+:TAG_W];
        assign read_index[port*INDEX_W+:INDEX_W] = a_index[(port*BANKS+bank)*INDEX_W+:INDEX_W];
        assign a_read_valid[port*BANKS+bank] = read_valid[port];
        assign a_read_tag[(port*BANKS+bank)*TAG_W+:TAG_W] = read_tag[port*TAG_W+:TAG_W];
      end

      atw_ldc_cache_dir #(
          .ENTRIES(ENTRIES),
          .TAG_W  (TAG_W),
          .PORTS  (CHANNELS)
      ) u_dir (
          .clk         (clk),
          .rst_n       (rst_n),
          .clear       (dir_clear),
          .write_enable(write_enable),
          .write_index (write_index),
          .write_tag   (write_tag),
          .read_index  (read_index),
          .read_valid  (read_valid),
          .read_tag    (read_tag)
      );
    end
  endgenerate

  // BYPASS
  // Stage C writes at most one line per slot in a cycle. Stage A takes the write into its read,
  // and stage B, which may wait behind a partly issued entry, takes it into the view it holds.
  // Stage C writes nothing, the misses of its lowest channel, or those of every channel left.
  // The bypass, hits and miss counts are formed for each of the three, and the fire and
  // free-entry compares only select one, which keeps them off these paths.
  localparam OUTCOMES = 3;  // nothing, lowest channel, every channel, from bit 0

  wire [CHANNELS-1:0] b_channels = b_payload_reg[P_CHANNELS+:CHANNELS];
  wire [CHANNELS-1:0] b_first = b_channels & (~b_channels + 1'b1);
  wire [OUTCOMES*POSITIONS-1:0] outcome_write = {whole_alloc, first_alloc, {POSITIONS{1'b0}}};
  wire [OUTCOMES-1:0] outcome_done = {1'b1, c_single, 1'b0};
  wire [OUTCOMES-1:0] outcome_move = {OUTCOMES{a_valid_reg}}
      & ({OUTCOMES{!b_valid_reg || !c_valid_reg}} | outcome_done);

  reg [POSITIONS-1:0] a_forward;
  reg [POSITIONS*TAG_W-1:0] a_forward_tag;
  reg [POSITIONS-1:0] b_forward;
  reg [POSITIONS*TAG_W-1:0] b_forward_tag;
  reg [OUTCOMES*POSITIONS-1:0] outcome_read;  // stage B takes the directory read
  reg [OUTCOMES*POSITIONS-1:0] outcome_stored_valid;
  reg [OUTCOMES*POSITIONS*TAG_W-1:0] outcome_stored_tag;
  reg [OUTCOMES*POSITIONS-1:0] outcome_hit;
  reg [OUTCOMES*CHANNELS*3-1:0] outcome_miss_count;
  reg [OUTCOMES*MISSES_W-1:0] outcome_whole_count;
  reg [OUTCOMES*3-1:0] outcome_first_count;
  reg [2:0] count;
  integer outcome;
  integer writer;
  integer source;
  integer channel;
  integer bank_index;

  always @(*) begin
    for (outcome = 0; outcome < OUTCOMES; outcome = outcome + 1) begin
      for (position = 0; position < POSITIONS; position = position + 1) begin
        a_forward[position] = 1'b0;
        b_forward[position] = 1'b0;
        a_forward_tag[position*TAG_W+:TAG_W] = {TAG_W{1'b0}};
        b_forward_tag[position*TAG_W+:TAG_W] = {TAG_W{1'b0}};
        for (writer = 0; writer < CHANNELS; writer = writer + 1) begin
          source = writer * BANKS + position % BANKS;
          if (dir_write_reg[source]
              && (dir_index_reg[source*INDEX_W+:INDEX_W] == a_index[position*INDEX_W+:INDEX_W]))
          begin
            a_forward[position] = 1'b1;
            a_forward_tag[position*TAG_W+:TAG_W] = dir_tag_reg[source*TAG_W+:TAG_W];
          end
        end
        for (writer = 0; writer < CHANNELS; writer = writer + 1) begin
          source = writer * BANKS + position % BANKS;
          if (outcome_write[outcome*POSITIONS+source]
              && (c_index[source*INDEX_W+:INDEX_W] == a_index[position*INDEX_W+:INDEX_W])) begin
            a_forward[position] = 1'b1;
            a_forward_tag[position*TAG_W+:TAG_W] = c_tag[source*TAG_W+:TAG_W];
          end
          if (outcome_write[outcome*POSITIONS+source]
              && (c_index[source*INDEX_W+:INDEX_W] == b_index[position*INDEX_W+:INDEX_W])) begin
            b_forward[position] = 1'b1;
            b_forward_tag[position*TAG_W+:TAG_W] = c_tag[source*TAG_W+:TAG_W];
          end
        end

        // The directory read is the latest input, so it joins after the selection.
        if (outcome_move[outcome]) begin
          outcome_read[outcome*POSITIONS+position] = !a_forward[position];
          outcome_stored_valid[outcome*POSITIONS+position] = a_forward[position];
          outcome_stored_tag[(outcome*POSITIONS+position)*TAG_W+:TAG_W] =
              a_forward_tag[position*TAG_W+:TAG_W];
        end else begin
          outcome_read[outcome*POSITIONS+position] = 1'b0;
          outcome_stored_valid[outcome*POSITIONS+position] =
              b_forward[position] || b_stored_valid_reg[position];
          outcome_stored_tag[(outcome*POSITIONS+position)*TAG_W+:TAG_W] = b_forward[position]
              ? b_forward_tag[position*TAG_W+:TAG_W] : b_stored_tag_reg[position*TAG_W+:TAG_W];
        end

        outcome_hit[outcome*POSITIONS+position] = b_forward[position]
            ? (b_forward_tag[position*TAG_W+:TAG_W] == b_tag[position*TAG_W+:TAG_W])
            : (b_stored_valid_reg[position]
               && (b_stored_tag_reg[position*TAG_W+:TAG_W] == b_tag[position*TAG_W+:TAG_W]));
      end

      // Misses per channel, in the whole entry and in its lowest channel
      outcome_whole_count[outcome*MISSES_W+:MISSES_W] = {MISSES_W{1'b0}};
      outcome_first_count[outcome*3+:3] = 3'd0;
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        count = 3'd0;
        for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
          count = count + {2'b00, b_owner_reg[channel*BANKS+bank_index]
              && !outcome_hit[outcome*POSITIONS+channel*BANKS+bank_index]};
        end
        outcome_miss_count[(outcome*CHANNELS+channel)*3+:3] = count;
        if (b_channels[channel]) begin
          outcome_whole_count[outcome*MISSES_W+:MISSES_W] =
              outcome_whole_count[outcome*MISSES_W+:MISSES_W] + {1'b0, count};
        end
        if (b_first[channel]) begin
          outcome_first_count[outcome*3+:3] = count;
        end
      end
    end
  end

  // OUTCOME OF STAGE C
  wire [OUTCOMES-1:0] c_outcome = {c_fire && enough_whole, c_fire && !enough_whole, !c_fire};
  reg [POSITIONS-1:0] b_read;
  reg [POSITIONS-1:0] b_kept_valid;
  reg [POSITIONS*TAG_W-1:0] b_kept_tag;
  reg [POSITIONS-1:0] b_stored_valid_next;
  reg [POSITIONS*TAG_W-1:0] b_stored_tag_next;
  reg [POSITIONS-1:0] c_hit_next;
  reg [CHANNELS*3-1:0] c_miss_count_next;
  reg [MISSES_W-1:0] b_whole_count;
  reg [2:0] b_first_count;

  always @(*) begin
    b_read = {POSITIONS{1'b0}};
    b_kept_valid = {POSITIONS{1'b0}};
    b_kept_tag = {(POSITIONS * TAG_W) {1'b0}};
    c_hit_next = {POSITIONS{1'b0}};
    c_miss_count_next = {(CHANNELS * 3) {1'b0}};
    b_whole_count = {MISSES_W{1'b0}};
    b_first_count = 3'd0;
    for (outcome = 0; outcome < OUTCOMES; outcome = outcome + 1) begin
      if (c_outcome[outcome]) begin
        b_read = b_read | outcome_read[outcome*POSITIONS+:POSITIONS];
        b_kept_valid = b_kept_valid | outcome_stored_valid[outcome*POSITIONS+:POSITIONS];
        b_kept_tag = b_kept_tag | outcome_stored_tag[outcome*POSITIONS*TAG_W+:POSITIONS*TAG_W];
        c_hit_next = c_hit_next | outcome_hit[outcome*POSITIONS+:POSITIONS];
        c_miss_count_next = c_miss_count_next | outcome_miss_count[outcome*CHANNELS*3+:CHANNELS*3];
        b_whole_count = b_whole_count | outcome_whole_count[outcome*MISSES_W+:MISSES_W];
        b_first_count = b_first_count | outcome_first_count[outcome*3+:3];
      end
    end

    for (position = 0; position < POSITIONS; position = position + 1) begin
      b_stored_valid_next[position] = b_read[position]
          ? a_read_valid[position] : b_kept_valid[position];
      b_stored_tag_next[position*TAG_W+:TAG_W] = b_read[position]
          ? a_read_tag[position*TAG_W+:TAG_W] : b_kept_tag[position*TAG_W+:TAG_W];
    end
  end

  // MISSES LEFT
  // Taken from stage B with the entry, and reduced by the lowest channel when it goes alone.
  wire [CHANNELS-1:0] c_rest = c_remaining_reg & ~c_first;
  wire [CHANNELS-1:0] c_rest_first = c_rest & (~c_rest + 1'b1);
  reg [2:0] rest_first_count;
  reg [POSITIONS-1:0] b_whole_alloc;
  reg [POSITIONS-1:0] b_first_alloc;
  reg [POSITIONS-1:0] rest_first_alloc;

  always @(*) begin
    rest_first_count = 3'd0;
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
      if (c_rest_first[channel]) begin
        rest_first_count = c_miss_count_reg[channel*3+:3];
      end
    end
    for (position = 0; position < POSITIONS; position = position + 1) begin
      b_whole_alloc[position] = b_owner_reg[position] && !c_hit_next[position]
          && b_channels[position/BANKS];
      b_first_alloc[position] = b_owner_reg[position] && !c_hit_next[position]
          && b_first[position/BANKS];
      rest_first_alloc[position] = c_miss_reg[position] && c_rest_first[position/BANKS];
    end
  end

  // STAGE B AND C
  always @(posedge clk) begin
    if (a_move) begin
      b_payload_reg <= a_payload_reg;
      b_owner_reg   <= a_owner_reg;
      b_row_reg     <= a_row_reg;
      b_column_reg  <= a_column_reg;
    end
    b_stored_valid_reg <= b_stored_valid_next;
    b_stored_tag_reg   <= b_stored_tag_next;
    if (b_move) begin
      c_payload_reg    <= b_payload_reg;
      c_row_reg        <= b_row_reg;
      c_column_reg     <= b_column_reg;
      c_miss_reg       <= b_owner_reg & ~c_hit_next;
      c_miss_count_reg <= c_miss_count_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg     <= 1'b0;
      b_valid_reg     <= 1'b0;
      c_valid_reg     <= 1'b0;
      c_remaining_reg <= {CHANNELS{1'b0}};
      c_split_reg     <= 1'b0;
    end else if (flush) begin
      a_valid_reg     <= 1'b0;
      b_valid_reg     <= 1'b0;
      c_valid_reg     <= 1'b0;
      c_remaining_reg <= {CHANNELS{1'b0}};
      c_split_reg     <= 1'b0;
    end else begin
      if (a_free) begin
        a_valid_reg <= s_entry_valid;
      end
      if (b_free) begin
        b_valid_reg <= a_valid_reg;
      end
      if (c_free) begin
        c_valid_reg <= b_valid_reg;
      end
      if (b_move) begin
        c_remaining_reg <= b_payload_reg[P_CHANNELS+:CHANNELS];
        c_split_reg     <= 1'b0;
      end else if (c_fire) begin
        c_remaining_reg <= c_remaining_reg & ~fire_channels;
        c_split_reg     <= 1'b1;
      end
    end
  end

  // An empty set of channels counts as single, as c_first then equals it.
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      c_whole_count_reg <= {MISSES_W{1'b0}};
      c_first_count_reg <= 3'd0;
      c_whole_alloc_reg <= {POSITIONS{1'b0}};
      c_first_alloc_reg <= {POSITIONS{1'b0}};
      c_single_reg      <= 1'b1;
    end else if (b_move) begin
      c_whole_count_reg <= b_whole_count;
      c_first_count_reg <= b_first_count;
      c_whole_alloc_reg <= b_whole_alloc;
      c_first_alloc_reg <= b_first_alloc;
      c_single_reg      <= b_first == b_channels;
    end else if (c_fire && enough_whole) begin
      c_whole_count_reg <= {MISSES_W{1'b0}};
      c_first_count_reg <= 3'd0;
      c_whole_alloc_reg <= {POSITIONS{1'b0}};
      c_first_alloc_reg <= {POSITIONS{1'b0}};
      c_single_reg      <= 1'b1;
    end else if (c_fire) begin
      c_whole_count_reg <= c_whole_count_reg - {{(MISSES_W - 3) {1'b0}}, c_first_count_reg};
      c_first_count_reg <= rest_first_count;
      c_whole_alloc_reg <= c_whole_alloc_reg & ~c_first_alloc_reg;
      c_first_alloc_reg <= rest_first_alloc;
      c_single_reg      <= c_rest_first == c_rest;
    end
  end

  // FILL REQUEST RING
  // Holds at most one request per busy fill entry, so it cannot overflow. The requests of a fire
  // are written into the ring from registers one cycle later, so the slot selects and data come
  // from flops. The read in that cycle takes a request still waiting there from those registers.
  reg [REQUEST_W-1:0] request_ring_reg[0:RING-1];
  reg [FILL_ID_W-1:0] request_head_reg;
  reg [FILL_ID_W-1:0] request_tail_reg;
  reg [COUNT_W-1:0] request_count_reg;
  reg request_valid_reg;
  reg [REQUEST_W-1:0] request_reg;
  wire                            request_load = (request_count_reg != {COUNT_W{1'b0}})
      && (!request_valid_reg || fill_req_ready) && !flush;
  wire [FILL_ID_W-1:0] alloc_step = c_fire ? fire_count[FILL_ID_W-1:0] : {FILL_ID_W{1'b0}};

  // REQUESTS BY RANK
  // The request of rank r goes to slot tail + r with the free entry of rank r, so slots and fill
  // entries come from registers, and only the line of each rank waits for the ranks.
  reg [POSITIONS*LINE_W-1:0] rank_line;
  reg [POSITIONS*REQUEST_W-1:0] rank_request;
  reg [POSITIONS-1:0] rank_fire;
  reg [LINE_W-1:0] line;
  integer rank_index;

  always @(*) begin
    for (rank_index = 0; rank_index < POSITIONS; rank_index = rank_index + 1) begin
      rank_line[rank_index*LINE_W+:LINE_W] = {LINE_W{1'b0}};
      for (position = 0; position < POSITIONS; position = position + 1) begin
        line = {c_row_reg[position*ROW_W+:ROW_W], c_column_reg[position*COLUMN_W+:COLUMN_W]};
        if (whole_alloc[position]
            && (c_rank[position*RANK_W+:RANK_W] == rank_index[RANK_W-1:0])) begin
          rank_line[rank_index*LINE_W+:LINE_W] = rank_line[rank_index*LINE_W+:LINE_W] | line;
        end
      end
      rank_fire[rank_index] = c_fire && (rank_index[RANK_W-1:0] < fire_count);
      rank_request[rank_index*REQUEST_W+:REQUEST_W] = {
        free_candidate[rank_index*FILL_ID_W+:FILL_ID_W], rank_line[rank_index*LINE_W+:LINE_W]
      };
    end
  end

  // RING WRITE
  reg [          POSITIONS-1:0] write_fire_reg;
  reg [POSITIONS*REQUEST_W-1:0] write_request_reg;
  reg [          FILL_ID_W-1:0] write_tail_reg;
  reg [               RING-1:0] write_start_reg;  // slot of rank 0, one-hot

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      write_fire_reg <= {POSITIONS{1'b0}};
    end else begin
      write_fire_reg <= rank_fire;
    end
  end

  always @(posedge clk) begin
    write_request_reg <= rank_request;
    write_tail_reg    <= request_tail_reg;
    write_start_reg   <= {{(RING - 1) {1'b0}}, 1'b1} << request_tail_reg;
  end

  reg     [          RING-1:0] slot_write;
  reg     [RING*REQUEST_W-1:0] slot_data;
  integer                      slot;
  integer                      ring_slot;

  always @(*) begin
    for (slot = 0; slot < RING; slot = slot + 1) begin
      slot_write[slot] = 1'b0;
      slot_data[slot*REQUEST_W+:REQUEST_W] = {REQUEST_W{1'b0}};
      for (rank_index = 0; rank_index < POSITIONS; rank_index = rank_index + 1) begin
        if ((rank_index < RING) && write_start_reg[(slot+RING*POSITIONS-rank_index)%RING]) begin
          slot_write[slot] = write_fire_reg[rank_index];
          slot_data[slot*REQUEST_W+:REQUEST_W] = write_request_reg[rank_index*REQUEST_W+:REQUEST_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (ring_slot = 0; ring_slot < RING; ring_slot = ring_slot + 1) begin
      if (slot_write[ring_slot]) begin
        request_ring_reg[ring_slot] <= slot_data[ring_slot*REQUEST_W+:REQUEST_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      request_head_reg  <= {FILL_ID_W{1'b0}};
      request_tail_reg  <= {FILL_ID_W{1'b0}};
      request_count_reg <= {COUNT_W{1'b0}};
      request_valid_reg <= 1'b0;
    end else begin
      request_tail_reg <= request_tail_reg + alloc_step;
      if (request_load) begin
        request_head_reg <= request_head_reg + 1'b1;
      end
      request_count_reg <= request_count_reg - {{(COUNT_W - 1) {1'b0}}, request_load} + alloc_count;
      if (request_load) begin
        request_valid_reg <= 1'b1;
      end else if (fill_req_ready) begin
        request_valid_reg <= 1'b0;
      end
    end
  end

  // RING READ
  wire [FILL_ID_W-1:0] head_rank = request_head_reg - write_tail_reg;
  reg  [REQUEST_W-1:0] head_request;

  always @(*) begin
    head_request = request_ring_reg[request_head_reg];
    for (rank_index = 0; rank_index < POSITIONS; rank_index = rank_index + 1) begin
      if ((rank_index < RING) && (head_rank == rank_index[FILL_ID_W-1:0])
          && write_fire_reg[rank_index]) begin
        head_request = write_request_reg[rank_index*REQUEST_W+:REQUEST_W];
      end
    end
  end

  always @(posedge clk) begin
    if (request_load) begin
      request_reg <= head_request;
    end
  end

  // A request not yet taken is withdrawn under flush, and its fill entry is freed at once.
  assign fill_req_valid = request_valid_reg && !flush;
  assign {fill_req_id, fill_req_row, fill_req_column} = request_reg;

  // ENTRY OUTPUT
  wire [POSITIONS-1:0] entry_used = c_payload_reg[P_USED+:POSITIONS];

  assign m_entry_valid = c_ready;
  assign m_entry_channels = fire_channels;
  assign m_entry_last = c_payload_reg[P_LAST] && c_final;
  assign m_entry_sof = c_payload_reg[P_SOF];
  assign m_entry_eol = c_payload_reg[P_EOL];
  assign m_entry_eof = c_payload_reg[P_EOF];
  assign m_entry_poison = c_payload_reg[P_POISON];
  assign m_entry_inside = c_payload_reg[P_INSIDE+:CHANNELS];
  assign m_entry_fx = c_payload_reg[P_FX+:CHANNELS*FRAC_W];
  assign m_entry_fy = c_payload_reg[P_FY+:CHANNELS*FRAC_W];
  assign m_entry_x0_offset = c_payload_reg[P_X0_OFFSET+:CHANNELS*4];
  assign m_entry_x1_offset = c_payload_reg[P_X1_OFFSET+:CHANNELS*4];
  assign m_entry_row_bit = c_payload_reg[P_ROW_BIT+:CHANNELS];
  assign m_entry_column_bit = c_payload_reg[P_COLUMN_BIT+:CHANNELS];
  assign m_entry_x_span = c_payload_reg[P_X_SPAN+:CHANNELS];
  assign m_entry_y_span = c_payload_reg[P_Y_SPAN+:CHANNELS];
  assign m_entry_used = entry_used & fire_used;
  assign m_entry_index = c_index;
  assign m_entry_miss = c_alloc;
  assign m_entry_fill_id = c_fill_id;

  assign empty = !a_valid_reg && !b_valid_reg && !c_valid_reg
      && (request_count_reg == {COUNT_W{1'b0}}) && !request_valid_reg;

endmodule
