// Cover points of the texel cache: full fill buffer and queue, pair splits, misses and poison.
`include "atw_defines.vh"

module atw_tcache_cover_chk #(
    parameter int MAX_READ_BURSTS = 32,
    parameter int FILL_ID_W = 5,
    parameter int SET_W = 7
) (
    input logic clk,
    input logic rst_n,

    // Tag stage
    input logic               pair_load,
    input logic               pair_split,
    input logic               pair_fit_x,
    input logic               pair_fit_y,
    input logic [FILL_ID_W:0] free_count,
    input logic               clear,

    // Entries into the request queue
    input logic                   entry_valid,
    input logic                   entry_ready,
    input logic                   entry_eye,
    input logic [            7:0] entry_lane_banks,
    input logic [    4*SET_W-1:0] entry_set,
    input logic [            3:0] entry_miss,
    input logic [4*FILL_ID_W-1:0] entry_fill_id,

    // Fill beats
    input logic                 s_beat_valid,
    input logic [FILL_ID_W-1:0] s_beat_id,
    input logic                 s_beat_last,

    // Texels
    input logic       m_texel_valid,
    input logic       m_texel_ready,
    input logic [1:0] m_texel_lane_valid,
    input logic [1:0] m_texel_poison
);

  localparam int TAG_BANKS = 4;

  wire entry_fire = entry_valid && entry_ready;
  wire [TAG_BANKS-1:0] entry_used = entry_lane_banks[3:0] | entry_lane_banks[7:4];
  wire [TAG_BANKS-1:0] entry_hit = entry_used & ~entry_miss;

  // FILLS IN FLIGHT
  // A fill is in flight from its allocation to its last beat. It is the current fill of its
  // line slot until a later miss allocates the same slot.
  logic [MAX_READ_BURSTS-1:0] in_flight_reg;
  logic [MAX_READ_BURSTS-1:0] current_reg;
  logic [MAX_READ_BURSTS-1:0] fill_eye_reg;
  logic [1:0] fill_bank_reg[MAX_READ_BURSTS];
  logic [SET_W-1:0] fill_set_reg[MAX_READ_BURSTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg <= '0;
      current_reg   <= '0;
    end else begin
      if (s_beat_valid && s_beat_last) begin
        in_flight_reg[s_beat_id] <= 1'b0;
      end
      if (entry_fire) begin
        for (int bank = 0; bank < TAG_BANKS; bank++) begin
          if (entry_miss[bank]) begin
            for (int id = 0; id < MAX_READ_BURSTS; id++) begin
              if (int'(fill_bank_reg[id]) == bank
                  && fill_set_reg[id] == entry_set[bank*SET_W+:SET_W]) begin
                current_reg[id] <= 1'b0;
              end
            end
          end
        end
        for (int bank = 0; bank < TAG_BANKS; bank++) begin
          if (entry_miss[bank]) begin
            in_flight_reg[entry_fill_id[bank*FILL_ID_W+:FILL_ID_W]] <= 1'b1;
            current_reg[entry_fill_id[bank*FILL_ID_W+:FILL_ID_W]]   <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (entry_fire) begin
      for (int bank = 0; bank < TAG_BANKS; bank++) begin
        if (entry_miss[bank]) begin
          fill_eye_reg[entry_fill_id[bank*FILL_ID_W+:FILL_ID_W]]  <= entry_eye;
          fill_bank_reg[entry_fill_id[bank*FILL_ID_W+:FILL_ID_W]] <= 2'(bank);
          fill_set_reg[entry_fill_id[bank*FILL_ID_W+:FILL_ID_W]]  <= entry_set[bank*SET_W+:SET_W];
        end
      end
    end
  end

  // LOOKUP AGAINST FILLS IN FLIGHT
  logic hit_in_flight;
  logic other_eye_in_flight;

  always_comb begin
    hit_in_flight = 1'b0;
    other_eye_in_flight = 1'b0;
    for (int id = 0; id < MAX_READ_BURSTS; id++) begin
      if (in_flight_reg[id] && current_reg[id] && entry_hit[fill_bank_reg[id]]
          && fill_set_reg[id] == entry_set[int'(fill_bank_reg[id])*SET_W+:SET_W]) begin
        hit_in_flight = 1'b1;
      end
      if (in_flight_reg[id] && fill_eye_reg[id] != entry_eye) begin
        other_eye_in_flight = 1'b1;
      end
    end
  end

  // COVER POINTS
  // every fill entry in use
  c_fill_entries_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) free_count == '0);

  // request queue full
  c_request_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) entry_valid && !entry_ready);

  // pair split by span
  c_pair_split_by_span :
  cover property (@(posedge clk) disable iff (!rst_n)
      pair_load && pair_split && !(pair_fit_x && pair_fit_y));

  // pair split by bank conflict
  c_pair_split_by_bank :
  cover property (@(posedge clk) disable iff (!rst_n)
      pair_load && pair_split && pair_fit_x && pair_fit_y);

  // miss under miss
  c_hit_on_fill_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) entry_fire && hit_in_flight);

  // eye invalidation
  c_eye_clear_with_fills_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) entry_fire && clear && other_eye_in_flight);

  // poisoned slot
  c_poisoned_slot_read_by_pair :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_texel_valid && m_texel_ready && m_texel_lane_valid == 2'b11 && m_texel_poison != 2'b00);

endmodule

bind atw_tcache atw_tcache_cover_chk #(
    .MAX_READ_BURSTS(MAX_READ_BURSTS),
    .FILL_ID_W      ($clog2(MAX_READ_BURSTS)),
    .SET_W          ((TCACHE_KB == 16) ? 6 : ((TCACHE_KB == 32) ? 7 : 8))
) u_atw_tcache_cover_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .pair_load         (u_tag.p_load),
    .pair_split        (u_tag.pair_split),
    .pair_fit_x        (u_tag.fit_x),
    .pair_fit_y        (u_tag.fit_y),
    .free_count        (u_tag.free_count_reg),
    .clear             (u_tag.c_clear_reg),
    .entry_valid       (entry_valid),
    .entry_ready       (entry_ready),
    .entry_eye         (entry_eye),
    .entry_lane_banks  (entry_lane_banks),
    .entry_set         (entry_set),
    .entry_miss        (entry_miss),
    .entry_fill_id     (entry_fill_id),
    .s_beat_valid      (s_beat_valid),
    .s_beat_id         (s_beat_id),
    .s_beat_last       (s_beat_last),
    .m_texel_valid     (m_texel_valid),
    .m_texel_ready     (m_texel_ready),
    .m_texel_lane_valid(m_texel_lane_valid),
    .m_texel_poison    (m_texel_poison)
);
