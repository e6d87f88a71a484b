// Texel cache tag stage: pair split, tag lookup, miss allocation and fill requests.
`include "atw_defines.vh"

module atw_tcache_tag #(
    parameter MAX_READ_BURSTS = 32,
    parameter TCACHE_KB       = 32,
    parameter FILL_ID_W       = $clog2(MAX_READ_BURSTS),                             // derived
    parameter SET_W           = (TCACHE_KB == 16) ? 6 : ((TCACHE_KB == 32) ? 7 : 8)  // derived
) (
    input wire clk,
    input wire rst_n,

    // Pairs from warp
    input  wire                      s_pair_valid,
    output wire                      s_pair_ready,
    input  wire                      s_pair_eye,
    input  wire [   `ATW_BAND_W-1:0] s_pair_band,
    input  wire [   `ATW_TILE_W-1:0] s_pair_tile_x,
    input  wire [               4:0] s_pair_px,
    input  wire [               4:0] s_pair_py,
    input  wire                      s_pair_first_of_eye,
    input  wire                      s_pair_last_of_tile,
    input  wire                      s_pair_last_of_band,
    input  wire [               3:0] s_pair_kind,
    input  wire [2*`ATW_COORD_W-1:0] s_pair_x0,
    input  wire [2*`ATW_COORD_W-1:0] s_pair_y0,
    input  wire [ 2*`ATW_FRAC_W-1:0] s_pair_fx,
    input  wire [ 2*`ATW_FRAC_W-1:0] s_pair_fy,
    input  wire [               1:0] s_pair_x_clamp,
    input  wire [               1:0] s_pair_y_clamp,

    // Fill requests toward fetch
    output wire                   m_fill_valid,
    input  wire                   m_fill_ready,
    output wire [  FILL_ID_W-1:0] m_fill_id,
    output wire                   m_fill_eye,
    output wire [`ATW_BAND_W-1:0] m_fill_band,
    output wire [`ATW_LINE_W-1:0] m_fill_lx,
    output wire [`ATW_LINE_W-1:0] m_fill_ly,

    // Fill entries freed by the data side
    input wire                 free_valid,
    input wire [FILL_ID_W-1:0] free_id,

    // Entries toward the request queue
    output wire                     m_entry_valid,
    input  wire                     m_entry_ready,
    output wire                     m_entry_eye,
    output wire [  `ATW_BAND_W-1:0] m_entry_band,
    output wire [  `ATW_TILE_W-1:0] m_entry_tile_x,
    output wire [              4:0] m_entry_px,
    output wire [              4:0] m_entry_py,
    output wire                     m_entry_last_of_tile,
    output wire                     m_entry_last_of_band,
    output wire [              1:0] m_entry_lane_valid,
    output wire [              3:0] m_entry_kind,
    output wire [2*`ATW_FRAC_W-1:0] m_entry_fx,
    output wire [2*`ATW_FRAC_W-1:0] m_entry_fy,
    output wire [              3:0] m_entry_x_low,         // x0[1:0] per lane
    output wire [              3:0] m_entry_y_low,         // y0[1:0] per lane
    output wire [              1:0] m_entry_x_clamp,
    output wire [              1:0] m_entry_y_clamp,
    output wire [              7:0] m_entry_lane_banks,    // tag banks read per lane
    output wire [             15:0] m_entry_bank_select,   // tag bank per data bank
    output wire [      4*SET_W-1:0] m_entry_set,
    output wire [              3:0] m_entry_miss,
    output wire [  4*FILL_ID_W-1:0] m_entry_fill_id
);

  // GEOMETRY
  localparam LINE_W = `ATW_LINE_W;
  localparam COORD_W = `ATW_COORD_W;
  localparam SET_X_W = (TCACHE_KB == 16) ? 3 : 4;
  localparam SET_Y_W = SET_W - SET_X_W;
  localparam SETS = 1 << SET_W;
  localparam TAG_X_W = LINE_W - 1 - SET_X_W;
  localparam TAG_Y_W = LINE_W - 1 - SET_Y_W;
  localparam TAG_W = TAG_X_W + TAG_Y_W;
  localparam TAG_BANKS = 4;
  localparam COUNT_W = FILL_ID_W + 1;
  localparam RING = 1 << FILL_ID_W;
  localparam [31:0] FILL_ENTRIES_VALUE = MAX_READ_BURSTS;
  localparam [COUNT_W-1:0] FILL_ENTRIES = FILL_ENTRIES_VALUE[COUNT_W-1:0];
  localparam [31:0] FREE_TAIL_VALUE = MAX_READ_BURSTS % RING;
  localparam [FILL_ID_W-1:0] FREE_TAIL_START = FREE_TAIL_VALUE[FILL_ID_W-1:0];
  localparam REQUEST_W = FILL_ID_W + 1 + `ATW_BAND_W + 2 * LINE_W;

  // PAYLOAD LAYOUT
  // Fields that ride through the tag pipeline unchanged.
  localparam P_BANK_SELECT = 0;
  localparam P_LANE_BANKS = P_BANK_SELECT + 16;
  localparam P_Y_CLAMP = P_LANE_BANKS + 8;
  localparam P_X_CLAMP = P_Y_CLAMP + 2;
  localparam P_Y_LOW = P_X_CLAMP + 2;
  localparam P_X_LOW = P_Y_LOW + 4;
  localparam P_FY = P_X_LOW + 4;
  localparam P_FX = P_FY + 2 * `ATW_FRAC_W;
  localparam P_KIND = P_FX + 2 * `ATW_FRAC_W;
  localparam P_LANE_VALID = P_KIND + 4;
  localparam P_LAST_OF_BAND = P_LANE_VALID + 2;
  localparam P_LAST_OF_TILE = P_LAST_OF_BAND + 1;
  localparam P_PY = P_LAST_OF_TILE + 1;
  localparam P_PX = P_PY + 5;
  localparam P_TILE_X = P_PX + 5;
  localparam P_BAND = P_TILE_X + `ATW_TILE_W;
  localparam P_EYE = P_BAND + `ATW_BAND_W;
  localparam PAYLOAD_W = P_EYE + 1;

  // INPUT SKID
  localparam POSITION_W = 1 + `ATW_BAND_W + `ATW_TILE_W + 5 + 5 + 3;
  localparam PAIR_W = POSITION_W + 4 + 4 * COORD_W + 4 * `ATW_FRAC_W + 4;

  wire                     pair_valid;
  wire                     pair_ready;
  wire                     pair_eye;
  wire [  `ATW_BAND_W-1:0] pair_band;
  wire [  `ATW_TILE_W-1:0] pair_tile_x;
  wire [              4:0] pair_px;
  wire [              4:0] pair_py;
  wire                     pair_first_of_eye;
  wire                     pair_last_of_tile;
  wire                     pair_last_of_band;
  wire [              3:0] pair_kind;
  wire [    2*COORD_W-1:0] pair_x0;
  wire [    2*COORD_W-1:0] pair_y0;
  wire [2*`ATW_FRAC_W-1:0] pair_fx;
  wire [2*`ATW_FRAC_W-1:0] pair_fy;
  wire [              1:0] pair_x_clamp;
  wire [              1:0] pair_y_clamp;

  atw_skid #(
      .WIDTH(PAIR_W)
  ) u_pair_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_pair_valid),
      .s_ready(s_pair_ready),
      .s_data({
        s_pair_eye,
        s_pair_band,
        s_pair_tile_x,
        s_pair_px,
        s_pair_py,
        s_pair_first_of_eye,
        s_pair_last_of_tile,
        s_pair_last_of_band,
        s_pair_kind,
        s_pair_x0,
        s_pair_y0,
        s_pair_fx,
        s_pair_fy,
        s_pair_x_clamp,
        s_pair_y_clamp
      }),
      .m_valid(pair_valid),
      .m_ready(pair_ready),
      .m_data({
        pair_eye,
        pair_band,
        pair_tile_x,
        pair_px,
        pair_py,
        pair_first_of_eye,
        pair_last_of_tile,
        pair_last_of_band,
        pair_kind,
        pair_x0,
        pair_y0,
        pair_fx,
        pair_fy,
        pair_x_clamp,
        pair_y_clamp
      })
  );

  // PIPELINE CONTROL
  reg                     p_valid_reg;
  reg                     a_valid_reg;
  reg                     b_valid_reg;
  reg                     c_valid_reg;
  wire                    c_fire;
  wire                    c_free = !c_valid_reg || c_fire;
  wire                    b_free = !b_valid_reg || c_free;
  wire                    a_free = !a_valid_reg || b_free;

  // LANE GEOMETRY
  // Texel t of a lane is (t[0] ? x1 : x0, t[1] ? y1 : y0).
  reg     [2*COORD_W-1:0] pair_x1;
  reg     [2*COORD_W-1:0] pair_y1;
  reg     [ 2*LINE_W-1:0] lane_lx0;
  reg     [ 2*LINE_W-1:0] lane_lx1;
  reg     [ 2*LINE_W-1:0] lane_ly0;
  reg     [ 2*LINE_W-1:0] lane_ly1;
  reg     [          1:0] lane_sample;
  reg     [         23:0] texel_x_low;  // x[2:0] of lane l texel t at (4 l + t) * 3
  reg     [         23:0] texel_y_low;
  integer                 lane;
  integer                 texel;

  always @(*) begin
    for (lane = 0; lane < 2; lane = lane + 1) begin
      pair_x1[lane*COORD_W+:COORD_W] =
          pair_x0[lane*COORD_W+:COORD_W] + {{(COORD_W - 1) {1'b0}}, !pair_x_clamp[lane]};
      pair_y1[lane*COORD_W+:COORD_W] =
          pair_y0[lane*COORD_W+:COORD_W] + {{(COORD_W - 1) {1'b0}}, !pair_y_clamp[lane]};
      lane_lx0[lane*LINE_W+:LINE_W] = pair_x0[lane*COORD_W+2+:LINE_W];
      lane_lx1[lane*LINE_W+:LINE_W] = pair_x1[lane*COORD_W+2+:LINE_W];
      lane_ly0[lane*LINE_W+:LINE_W] = pair_y0[lane*COORD_W+2+:LINE_W];
      lane_ly1[lane*LINE_W+:LINE_W] = pair_y1[lane*COORD_W+2+:LINE_W];
      lane_sample[lane] = (pair_kind[lane*2+:2] == `ATW_KIND_SAMPLE);
      for (texel = 0; texel < 4; texel = texel + 1) begin
        texel_x_low[(lane*4+texel)*3+:3] =
            (texel % 2 == 1) ? pair_x1[lane*COORD_W+:3] : pair_x0[lane*COORD_W+:3];
        texel_y_low[(lane*4+texel)*3+:3] =
            (texel / 2 == 1) ? pair_y1[lane*COORD_W+:3] : pair_y0[lane*COORD_W+:3];
      end
    end
  end

  // SPLIT DECISION
  // Once the lines fit one 2x2 group, two texels are on the same line exactly when
  // their tag banks match, so the bank rule needs only the low three bits.
  wire [LINE_W:0] lx0_left = {1'b0, lane_lx0[0+:LINE_W]};
  wire [LINE_W:0] lx0_right = {1'b0, lane_lx0[LINE_W+:LINE_W]};
  wire [LINE_W:0] ly0_left = {1'b0, lane_ly0[0+:LINE_W]};
  wire [LINE_W:0] ly0_right = {1'b0, lane_ly0[LINE_W+:LINE_W]};
  wire x_span_left = lane_lx1[0+:LINE_W] != lane_lx0[0+:LINE_W];
  wire x_span_right = lane_lx1[LINE_W+:LINE_W] != lane_lx0[LINE_W+:LINE_W];
  wire y_span_left = lane_ly1[0+:LINE_W] != lane_ly0[0+:LINE_W];
  wire y_span_right = lane_ly1[LINE_W+:LINE_W] != lane_ly0[LINE_W+:LINE_W];
  wire fit_x = (lx0_left == lx0_right)
      || ((lx0_right == lx0_left + 1'b1) && !x_span_right)
      || ((lx0_left == lx0_right + 1'b1) && !x_span_left);
  wire fit_y = (ly0_left == ly0_right)
      || ((ly0_right == ly0_left + 1'b1) && !y_span_right)
      || ((ly0_left == ly0_right + 1'b1) && !y_span_left);

  reg bank_conflict;
  integer left_texel;
  integer right_texel;

  always @(*) begin
    bank_conflict = 1'b0;
    for (left_texel = 0; left_texel < 4; left_texel = left_texel + 1) begin
      for (right_texel = 4; right_texel < 8; right_texel = right_texel + 1) begin
        if ((texel_x_low[left_texel*3+:2] == texel_x_low[right_texel*3+:2])
            && (texel_y_low[left_texel*3] == texel_y_low[right_texel*3])
            && ((texel_x_low[left_texel*3+2] != texel_x_low[right_texel*3+2])
                || (texel_y_low[left_texel*3+2] != texel_y_low[right_texel*3+2]))) begin
          bank_conflict = 1'b1;
        end
      end
    end
  end

  wire pair_split = lane_sample[0] && lane_sample[1] && (!fit_x || !fit_y || bank_conflict);

  // STAGE P
  // The pair and its split decision are registered ahead of entry formation, to keep the fit
  // and bank tests out of the bank assignment's cycle.
  localparam P_PAIR_W = POSITION_W + 4 + 4 * `ATW_FRAC_W + 8 + 4;

  reg  [P_PAIR_W-1:0] p_pair_reg;
  reg                 p_split_reg;
  reg  [         1:0] p_sample_reg;
  reg  [2*LINE_W-1:0] p_lx0_reg;
  reg  [2*LINE_W-1:0] p_lx1_reg;
  reg  [2*LINE_W-1:0] p_ly0_reg;
  reg  [2*LINE_W-1:0] p_ly1_reg;
  reg  [        23:0] p_texel_x_low_reg;
  reg  [        23:0] p_texel_y_low_reg;
  reg                 p_valid_next;
  wire                p_free;
  wire                p_load = pair_valid && p_free;

  assign pair_ready = p_free;

  always @(*) begin
    p_valid_next = p_valid_reg;
    if (p_free) begin
      p_valid_next = pair_valid;
    end
  end

  always @(posedge clk) begin
    if (p_load) begin
      p_pair_reg <= {
        pair_eye,
        pair_band,
        pair_tile_x,
        pair_px,
        pair_py,
        pair_first_of_eye,
        pair_last_of_tile,
        pair_last_of_band,
        pair_kind,
        pair_fx,
        pair_fy,
        pair_x0[COORD_W+:2],
        pair_x0[0+:2],
        pair_y0[COORD_W+:2],
        pair_y0[0+:2],
        pair_x_clamp,
        pair_y_clamp
      };
      p_split_reg <= pair_split;
      p_sample_reg <= lane_sample;
      p_lx0_reg <= lane_lx0;
      p_lx1_reg <= lane_lx1;
      p_ly0_reg <= lane_ly0;
      p_ly1_reg <= lane_ly1;
      p_texel_x_low_reg <= texel_x_low;
      p_texel_y_low_reg <= texel_y_low;
    end
  end

  wire                     p_eye;
  wire [  `ATW_BAND_W-1:0] p_band;
  wire [  `ATW_TILE_W-1:0] p_tile_x;
  wire [              4:0] p_px;
  wire [              4:0] p_py;
  wire                     p_first_of_eye;
  wire                     p_last_of_tile;
  wire                     p_last_of_band;
  wire [              3:0] p_kind;
  wire [2*`ATW_FRAC_W-1:0] p_fx;
  wire [2*`ATW_FRAC_W-1:0] p_fy;
  wire [              3:0] p_x_low;
  wire [              3:0] p_y_low;
  wire [              1:0] p_x_clamp;
  wire [              1:0] p_y_clamp;

  assign {p_eye,
          p_band,
          p_tile_x,
          p_px,
          p_py,
          p_first_of_eye,
          p_last_of_tile,
          p_last_of_band,
          p_kind,
          p_fx,
          p_fy,
          p_x_low,
          p_y_low,
          p_x_clamp,
          p_y_clamp} = p_pair_reg;

  // ENTRY FORMATION
  reg        second_reg;
  reg        second_next;
  wire       split_first = p_split_reg && !second_reg;
  wire       split_second = p_split_reg && second_reg;
  wire [1:0] entry_lane_valid = split_first ? 2'b01 : (split_second ? 2'b10 : 2'b11);
  wire [1:0] entry_need = entry_lane_valid & p_sample_reg;
  wire       a_load = p_valid_reg && a_free;

  assign p_free = !p_valid_reg || (a_free && !split_first);

  always @(*) begin
    second_next = second_reg;
    if (a_load) begin
      second_next = split_first;
    end
  end

  // LINES PER TAG BANK
  reg     [       TAG_BANKS-1:0] entry_used;
  reg     [                 7:0] entry_lane_banks;
  reg     [TAG_BANKS*LINE_W-1:0] entry_lx;
  reg     [TAG_BANKS*LINE_W-1:0] entry_ly;
  reg                            lane_x_hit;
  reg                            lane_y_hit;
  integer                        bank;

  always @(*) begin
    entry_used = {TAG_BANKS{1'b0}};
    entry_lane_banks = 8'd0;
    entry_lx = {(TAG_BANKS * LINE_W) {1'b0}};
    entry_ly = {(TAG_BANKS * LINE_W) {1'b0}};
    for (bank = 0; bank < TAG_BANKS; bank = bank + 1) begin
      for (lane = 1; lane >= 0; lane = lane - 1) begin
        lane_x_hit = (p_lx0_reg[lane*LINE_W] == bank[0]) || (p_lx1_reg[lane*LINE_W] == bank[0]);
        lane_y_hit = (p_ly0_reg[lane*LINE_W] == bank[1]) || (p_ly1_reg[lane*LINE_W] == bank[1]);
        if (entry_need[lane] && lane_x_hit && lane_y_hit) begin
          entry_used[bank] = 1'b1;
          entry_lane_banks[lane*4+bank] = 1'b1;
          entry_lx[bank*LINE_W+:LINE_W] = (p_lx0_reg[lane*LINE_W] == bank[0])
              ? p_lx0_reg[lane*LINE_W+:LINE_W] : p_lx1_reg[lane*LINE_W+:LINE_W];
          entry_ly[bank*LINE_W+:LINE_W] = (p_ly0_reg[lane*LINE_W] == bank[1])
              ? p_ly0_reg[lane*LINE_W+:LINE_W] : p_ly1_reg[lane*LINE_W+:LINE_W];
        end
      end
    end
  end

  // TAG BANK PER DATA BANK
  // A data bank takes the tag bank of the first needed texel, in lane and texel order, that
  // falls in it. Each data bank finds its first texel on its own, because claiming the banks
  // texel by texel made one chain through all eight texels.
  reg     [15:0] entry_bank_select;
  reg     [ 7:0] texel_in_bank;  // by lane * 4 + texel
  reg     [ 7:0] texel_before;
  reg     [ 7:0] texel_first;
  integer        data_bank;
  integer        order;

  always @(*) begin
    entry_bank_select = 16'd0;
    for (data_bank = 0; data_bank < 8; data_bank = data_bank + 1) begin
      for (order = 0; order < 8; order = order + 1) begin
        texel_in_bank[order] = entry_need[order/4]
            && ({p_texel_y_low_reg[order*3], p_texel_x_low_reg[order*3+:2]} == data_bank[2:0]);
      end

      texel_before[0] = 1'b0;
      for (order = 1; order < 8; order = order + 1) begin
        texel_before[order] = texel_before[order-1] || texel_in_bank[order-1];
      end
      texel_first = texel_in_bank & ~texel_before;

      for (order = 0; order < 8; order = order + 1) begin
        entry_bank_select[data_bank*2+:2] = entry_bank_select[data_bank*2+:2]
            | ({2{texel_first[order]}}
               & {p_texel_y_low_reg[order*3+2], p_texel_x_low_reg[order*3+2]});
      end
    end
  end

  wire [PAYLOAD_W-1:0] entry_payload = {
    p_eye,
    p_band,
    p_tile_x,
    p_px,
    p_py,
    p_last_of_tile && !split_first,
    p_last_of_band && !split_first,
    entry_lane_valid,
    p_kind,
    p_fx,
    p_fy,
    p_x_low,
    p_y_low,
    p_x_clamp,
    p_y_clamp,
    entry_lane_banks,
    entry_bank_select
  };

  // SET AND TAG SPLIT
  reg [TAG_BANKS*SET_W-1:0] entry_set;
  reg [TAG_BANKS*TAG_W-1:0] entry_tag;

  always @(*) begin
    for (bank = 0; bank < TAG_BANKS; bank = bank + 1) begin
      entry_set[bank*SET_W+:SET_W] = {
        entry_ly[bank*LINE_W+1+:SET_Y_W], entry_lx[bank*LINE_W+1+:SET_X_W]
      };
      entry_tag[bank*TAG_W+:TAG_W] = {
        entry_ly[bank*LINE_W+1+SET_Y_W+:TAG_Y_W], entry_lx[bank*LINE_W+1+SET_X_W+:TAG_X_W]
      };
    end
  end

  // STAGE A
  reg                       a_valid_next;
  reg                       a_clear_reg;
  reg [      TAG_BANKS-1:0] a_used_reg;
  reg [TAG_BANKS*SET_W-1:0] a_set_reg;
  reg [TAG_BANKS*TAG_W-1:0] a_tag_reg;
  reg [      PAYLOAD_W-1:0] a_payload_reg;

  always @(*) begin
    a_valid_next = a_valid_reg;
    if (a_free) begin
      a_valid_next = p_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (a_load) begin
      a_clear_reg   <= p_first_of_eye && !split_second;
      a_used_reg    <= entry_used;
      a_set_reg     <= entry_set;
      a_tag_reg     <= entry_tag;
      a_payload_reg <= entry_payload;
    end
  end

  // TAG STORE
  // One flop array per tag bank, so that a 2x2 group of lines reads in one cycle.
  reg                        c_clear_reg;
  reg  [      TAG_BANKS-1:0] c_used_reg;
  reg  [TAG_BANKS*SET_W-1:0] c_set_reg;
  // The tag is held twice: one copy writes the tag store and its bypass, which fan out to every
  // set, and the other feeds the fill requests.
  (* keep *)
  reg  [TAG_BANKS*TAG_W-1:0] c_tag_reg;
  (* keep *)
  reg  [TAG_BANKS*TAG_W-1:0] c_write_tag_reg;
  reg  [      PAYLOAD_W-1:0] c_payload_reg;
  reg                        b_clear_reg;
  reg  [      TAG_BANKS-1:0] b_used_reg;
  reg  [TAG_BANKS*SET_W-1:0] b_set_reg;
  reg  [TAG_BANKS*TAG_W-1:0] b_tag_reg;
  reg  [      TAG_BANKS-1:0] b_stored_valid_reg;
  reg  [TAG_BANKS*TAG_W-1:0] b_stored_tag_reg;
  wire [      TAG_BANKS-1:0] b_stored_valid_next;
  wire [TAG_BANKS*TAG_W-1:0] b_stored_tag_next;
  wire [      TAG_BANKS-1:0] c_hit_next;
  wire                       c_clear_fire = c_fire && c_clear_reg;

  genvar tag_bank;
  generate
    for (tag_bank = 0; tag_bank < TAG_BANKS; tag_bank = tag_bank + 1) begin : gen_tag_bank
      reg  [TAG_W-1:0] tag_mem                                            [0:SETS-1];
      reg  [ SETS-1:0] valid_reg;
      reg  [ SETS-1:0] valid_next;
      wire [SET_W-1:0] write_set = c_set_reg[tag_bank*SET_W+:SET_W];
      wire [SET_W-1:0] a_set = a_set_reg[tag_bank*SET_W+:SET_W];
      wire [SET_W-1:0] b_set = b_set_reg[tag_bank*SET_W+:SET_W];
      wire [TAG_W-1:0] b_tag = b_tag_reg[tag_bank*TAG_W+:TAG_W];
      wire [TAG_W-1:0] write_tag = c_write_tag_reg[tag_bank*TAG_W+:TAG_W];
      wire             write = c_fire && c_used_reg[tag_bank];

      // UPDATE
      always @(*) begin
        valid_next = valid_reg;
        if (c_clear_fire) begin
          valid_next = {SETS{1'b0}};
        end
        if (write) begin
          valid_next[write_set] = 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= {SETS{1'b0}};
        end else begin
          valid_reg <= valid_next;
        end
      end

      always @(posedge clk) begin
        if (write) begin
          tag_mem[write_set] <= write_tag;
        end
      end

      // READ WITH BYPASS
      // Stage C writes the set with its own line and valid set, whether it hit
      // or missed, so the forwarded value does not wait for its compare.
      wire a_forward = write && (write_set == a_set);
      wire b_forward = write && (write_set == b_set);

      assign b_stored_valid_next[tag_bank] = a_forward || (valid_reg[a_set] && !c_clear_fire);
      assign b_stored_tag_next[tag_bank*TAG_W+:TAG_W] = a_forward ? write_tag : tag_mem[a_set];

      // HIT TEST
      // Stage B compares its tag with both the stored and the forwarded line, and the bypass
      // only picks the result. This keeps the compare out of stage C, where the miss decides the
      // free-list and request-ring updates.
      wire write_match = (write_tag == b_tag);
      wire stored_match = (b_stored_tag_reg[tag_bank*TAG_W+:TAG_W] == b_tag);

      assign c_hit_next[tag_bank] = !b_clear_reg && (b_forward ? write_match
          : (b_stored_valid_reg[tag_bank] && !c_clear_fire && stored_match));
    end
  endgenerate

  // STAGE B
  reg  [PAYLOAD_W-1:0] b_payload_reg;
  reg  [TAG_BANKS-1:0] c_hit_reg;
  reg                  b_valid_next;
  reg                  c_valid_next;
  wire                 a_move = a_valid_reg && b_free;
  wire                 b_move = b_valid_reg && c_free;

  always @(*) begin
    b_valid_next = b_valid_reg;
    c_valid_next = c_valid_reg;
    if (b_free) begin
      b_valid_next = a_valid_reg;
    end
    if (c_free) begin
      c_valid_next = b_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (a_move) begin
      b_clear_reg        <= a_clear_reg;
      b_used_reg         <= a_used_reg;
      b_set_reg          <= a_set_reg;
      b_tag_reg          <= a_tag_reg;
      b_payload_reg      <= a_payload_reg;
      b_stored_valid_reg <= b_stored_valid_next;
      b_stored_tag_reg   <= b_stored_tag_next;
    end
  end

  // STAGE C
  always @(posedge clk) begin
    if (b_move) begin
      c_clear_reg     <= b_clear_reg;
      c_used_reg      <= b_used_reg;
      c_set_reg       <= b_set_reg;
      c_tag_reg       <= b_tag_reg;
      c_write_tag_reg <= b_tag_reg;
      c_payload_reg   <= b_payload_reg;
      c_hit_reg       <= c_hit_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      second_reg  <= 1'b0;
      p_valid_reg <= 1'b0;
      a_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
    end else begin
      second_reg  <= second_next;
      p_valid_reg <= p_valid_next;
      a_valid_reg <= a_valid_next;
      b_valid_reg <= b_valid_next;
      c_valid_reg <= c_valid_next;
    end
  end

  // HIT AND MISS
  reg [TAG_BANKS-1:0] c_miss;

  always @(*) begin
    for (bank = 0; bank < TAG_BANKS; bank = bank + 1) begin
      c_miss[bank] = c_used_reg[bank] && !c_hit_reg[bank];
    end
  end

  // Miss k takes the free-list entry after the misses of the lower banks.
  wire [1:0] miss_rank1 = {1'b0, c_miss[0]};
  wire [1:0] miss_rank2 = miss_rank1 + {1'b0, c_miss[1]};
  wire [1:0] miss_rank3 = miss_rank2 + {1'b0, c_miss[2]};
  wire [2:0] miss_count = {1'b0, miss_rank3} + {2'b00, c_miss[3]};
  wire [7:0] miss_rank = {miss_rank3, miss_rank2, miss_rank1, 2'd0};
  wire [FILL_ID_W-1:0] miss_step;

  generate
    if (FILL_ID_W > 3) begin : gen_wide_step
      assign miss_step = {{(FILL_ID_W - 3) {1'b0}}, miss_count};
    end else begin : gen_narrow_step
      assign miss_step = miss_count;
    end
  endgenerate

  // FREE LIST
  reg [FILL_ID_W-1:0] free_ring_reg[0:RING-1];
  reg [FILL_ID_W-1:0] free_head_reg;
  reg [FILL_ID_W-1:0] free_tail_reg;
  reg [COUNT_W-1:0] free_count_reg;
  wire enough_free = {{(COUNT_W - 3) {1'b0}}, miss_count} <= free_count_reg;
  reg [4*FILL_ID_W-1:0] free_candidate;
  reg [4*FILL_ID_W-1:0] c_fill_id;
  reg [FILL_ID_W-1:0] candidate_index;
  integer rank;
  integer slot;

  always @(*) begin
    for (rank = 0; rank < 4; rank = rank + 1) begin
      candidate_index = free_head_reg + rank[FILL_ID_W-1:0];
      free_candidate[rank*FILL_ID_W+:FILL_ID_W] = free_ring_reg[candidate_index];
    end
    for (bank = 0; bank < TAG_BANKS; bank = bank + 1) begin
      c_fill_id[bank*FILL_ID_W+:FILL_ID_W] =
          free_candidate[miss_rank[bank*2+:2]*FILL_ID_W+:FILL_ID_W];
    end
  end

  assign m_entry_valid = c_valid_reg && enough_free;
  assign c_fire = m_entry_valid && m_entry_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot = 0; slot < RING; slot = slot + 1) begin
        free_ring_reg[slot] <= slot[FILL_ID_W-1:0];
      end
      free_head_reg  <= {FILL_ID_W{1'b0}};
      free_tail_reg  <= FREE_TAIL_START;
      free_count_reg <= FILL_ENTRIES;
    end else begin
      if (free_valid) begin
        free_ring_reg[free_tail_reg] <= free_id;
        free_tail_reg <= free_tail_reg + 1'b1;
      end
      if (c_fire) begin
        free_head_reg <= free_head_reg + miss_step;
      end
      free_count_reg <= free_count_reg + {{(COUNT_W - 1) {1'b0}}, free_valid}
          - (c_fire ? {{(COUNT_W - 3) {1'b0}}, miss_count} : {COUNT_W{1'b0}});
    end
  end

  // FILL REQUEST RING
  // Holds at most one request per busy fill entry, so it cannot overflow.
  reg [REQUEST_W-1:0] request_ring_reg[0:RING-1];
  reg [FILL_ID_W-1:0] request_head_reg;
  reg [FILL_ID_W-1:0] request_tail_reg;
  reg [COUNT_W-1:0] request_count_reg;
  wire request_skid_ready;
  wire request_pop = (request_count_reg != {COUNT_W{1'b0}}) && request_skid_ready;
  wire c_eye = c_payload_reg[P_EYE];
  wire [`ATW_BAND_W-1:0] c_band = c_payload_reg[P_BAND+:`ATW_BAND_W];

  reg [TAG_BANKS*FILL_ID_W-1:0] request_index;
  reg [TAG_BANKS*REQUEST_W-1:0] request_data;

  always @(*) begin
    for (bank = 0; bank < TAG_BANKS; bank = bank + 1) begin
      request_index[bank*FILL_ID_W+:FILL_ID_W] = request_tail_reg
          + {{(FILL_ID_W - 2) {1'b0}}, miss_rank[bank*2+:2]};
      request_data[bank*REQUEST_W+:REQUEST_W] = {
        c_fill_id[bank*FILL_ID_W+:FILL_ID_W],
        c_eye,
        c_band,
        c_tag_reg[bank*TAG_W+:TAG_X_W],
        c_set_reg[bank*SET_W+:SET_X_W],
        bank[0],
        c_tag_reg[bank*TAG_W+TAG_X_W+:TAG_Y_W],
        c_set_reg[bank*SET_W+SET_X_W+:SET_Y_W],
        bank[1]
      };
    end
  end

  always @(posedge clk) begin
    for (bank = 0; bank < TAG_BANKS; bank = bank + 1) begin
      if (c_fire && c_miss[bank]) begin
        request_ring_reg[request_index[bank*FILL_ID_W+:FILL_ID_W]] <=
            request_data[bank*REQUEST_W+:REQUEST_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      request_head_reg  <= {FILL_ID_W{1'b0}};
      request_tail_reg  <= {FILL_ID_W{1'b0}};
      request_count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (c_fire) begin
        request_tail_reg <= request_tail_reg + miss_step;
      end
      if (request_pop) begin
        request_head_reg <= request_head_reg + 1'b1;
      end
      request_count_reg <= request_count_reg - {{(COUNT_W - 1) {1'b0}}, request_pop}
          + (c_fire ? {{(COUNT_W - 3) {1'b0}}, miss_count} : {COUNT_W{1'b0}});
    end
  end

  atw_skid #(
      .WIDTH(REQUEST_W)
  ) u_fill_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(request_count_reg != {COUNT_W{1'b0}}),
      .s_ready(request_skid_ready),
      .s_data (request_ring_reg[request_head_reg]),
      .m_valid(m_fill_valid),
      .m_ready(m_fill_ready),
      .m_data ({m_fill_id, m_fill_eye, m_fill_band, m_fill_lx, m_fill_ly})
  );

  // ENTRY OUTPUT
  assign m_entry_eye          = c_payload_reg[P_EYE];
  assign m_entry_band         = c_payload_reg[P_BAND+:`ATW_BAND_W];
  assign m_entry_tile_x       = c_payload_reg[P_TILE_X+:`ATW_TILE_W];
  assign m_entry_px           = c_payload_reg[P_PX+:5];
  assign m_entry_py           = c_payload_reg[P_PY+:5];
  assign m_entry_last_of_tile = c_payload_reg[P_LAST_OF_TILE];
  assign m_entry_last_of_band = c_payload_reg[P_LAST_OF_BAND];
  assign m_entry_lane_valid   = c_payload_reg[P_LANE_VALID+:2];
  assign m_entry_kind         = c_payload_reg[P_KIND+:4];
  assign m_entry_fx           = c_payload_reg[P_FX+:2*`ATW_FRAC_W];
  assign m_entry_fy           = c_payload_reg[P_FY+:2*`ATW_FRAC_W];
  assign m_entry_x_low        = c_payload_reg[P_X_LOW+:4];
  assign m_entry_y_low        = c_payload_reg[P_Y_LOW+:4];
  assign m_entry_x_clamp      = c_payload_reg[P_X_CLAMP+:2];
  assign m_entry_y_clamp      = c_payload_reg[P_Y_CLAMP+:2];
  assign m_entry_lane_banks   = c_payload_reg[P_LANE_BANKS+:8];
  assign m_entry_bank_select  = c_payload_reg[P_BANK_SELECT+:16];
  assign m_entry_set          = c_set_reg;
  assign m_entry_miss         = c_miss;
  assign m_entry_fill_id      = c_fill_id;

endmodule
