// Concurrent twins of the formal properties of band retirement.
`include "atw_defines.vh"
module atw_wr_retire_twins_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   tile_load,
    input logic [`ATW_BAND_W-1:0] tile_band,
    input logic                   tile_poison,
    input logic                   tile_last_of_band,
    input logic                   emit,
    input logic                   emit_band_end,
    input logic                   b_error,
    input logic                   b_fire,
    input logic [            1:0] b_slot,
    input logic [            4:0] pending             [4],
    input logic                   slot_valid          [4],
    input logic                   retire,
    input logic                   m_retire_valid,
    input logic [`ATW_BAND_W-1:0] m_retire_band,
    input logic                   m_retire_read_error,
    input logic                   m_retire_write_error
);

  localparam int MAX_WRITE_BURSTS = 16;
  localparam int BAND_TABLE = 8;
  localparam int RETIRE_WAIT_LIMIT = 2;

  // BAND MODEL
  logic [`ATW_BAND_W-1:0] band_number     [BAND_TABLE];
  logic                   band_read_error [BAND_TABLE];
  logic                   band_write_error[BAND_TABLE];
  logic                   band_issued     [BAND_TABLE];
  logic [            4:0] band_bursts     [BAND_TABLE];
  logic [            2:0] band_head;
  logic [            2:0] band_tail;
  logic [            3:0] band_count;
  logic                   new_band;
  logic [            2:0] current_index;
  logic [            2:0] load_index;

  // BURST MODEL
  // Bursts keep generation order through AW and B, so a FIFO of band
  // indices names the band of every response.
  logic [            2:0] burst_index     [        16];
  logic [            3:0] burst_head;
  logic [            3:0] burst_tail;
  logic [            2:0] b_index;
  logic [            1:0] retire_wait;

  assign load_index = new_band ? band_tail : current_index;
  assign b_index    = burst_index[burst_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      band_head     <= '0;
      band_tail     <= '0;
      band_count    <= '0;
      new_band      <= 1'b1;
      current_index <= '1;
      burst_head    <= '0;
      burst_tail    <= '0;
      for (int index = 0; index < BAND_TABLE; index++) begin
        band_bursts[index] <= '0;
        band_issued[index] <= 1'b0;
      end
    end else begin
      if (tile_load) begin
        new_band      <= tile_last_of_band;
        current_index <= load_index;
        if (new_band) begin
          band_number[band_tail]      <= tile_band;
          band_read_error[band_tail]  <= tile_poison;
          band_write_error[band_tail] <= 1'b0;
          band_issued[band_tail]      <= 1'b0;
          band_tail                   <= band_tail + 1'b1;
        end else if (tile_poison) begin
          band_read_error[current_index] <= 1'b1;
        end
      end
      if (emit) begin
        burst_index[burst_tail] <= current_index;
        burst_tail <= burst_tail + 1'b1;
        if (emit_band_end) begin
          band_issued[current_index] <= 1'b1;
        end
      end
      if (b_fire) begin
        burst_head <= burst_head + 1'b1;
        if (b_error) begin
          band_write_error[b_index] <= 1'b1;
        end
      end
      for (int index = 0; index < BAND_TABLE; index++) begin
        band_bursts[index] <= band_bursts[index]
            + 5'(emit && (current_index == 3'(index))) - 5'(b_fire && (b_index == 3'(index)));
      end
      band_count <= band_count + 4'(tile_load && new_band) - 4'(m_retire_valid);
      if (m_retire_valid) begin
        band_head <= band_head + 1'b1;
      end
    end
  end

  wire head_done = (band_count != 0) && band_issued[band_head] && (band_bursts[band_head] == 0);

  // Bands still in the slot table: live, except the one being reported as retired
  logic [           2:0] band_offset     [BAND_TABLE];  // distance from the head, modulo 8
  logic [BAND_TABLE-1:0] band_held;
  logic                  free_slots_idle;

  always_comb begin
    for (int index = 0; index < BAND_TABLE; index++) begin
      band_offset[index] = 3'(index) - band_head;
      band_held[index] = (4'(band_offset[index]) < band_count)
          && !(m_retire_valid && band_offset[index] == 3'd0);
    end
    free_slots_idle = 1'b1;
    for (int slot = 0; slot < 4; slot++) begin
      if (!band_held[slot] && !band_held[slot+4] && (slot_valid[slot] || pending[slot] != 0)) begin
        free_slots_idle = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !head_done || m_retire_valid) begin
      retire_wait <= '0;
    end else begin
      retire_wait <= retire_wait + 1'b1;
    end
  end

  // PROPERTIES
  a_retire_band_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_retire_valid |-> band_count != 0 && m_retire_band == band_number[band_head])
  else $error("atw_wr_retire: band %0d retired out of order or twice", m_retire_band);

  a_retire_after_responses :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_retire_valid |-> band_issued[band_head] && band_bursts[band_head] == 0)
  else $error("atw_wr_retire: band %0d retired with a burst outstanding", m_retire_band);

  a_retire_errors :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_retire_valid |-> m_retire_read_error == band_read_error[band_head]
      && m_retire_write_error == band_write_error[band_head])
  else $error("atw_wr_retire: band %0d retired with wrong error flags", m_retire_band);

  a_retire_prompt :
  assert property (@(posedge clk) disable iff (!rst_n) int'(retire_wait) <= RETIRE_WAIT_LIMIT)
  else $error("atw_wr_retire: finished band not retired");

  a_retire_wait_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_wait == 0 || (retire_wait == 1 && m_retire_valid))
  else $error("atw_wr_retire: finished band waited more than one cycle");

  a_retire_when_done :
  assert property (@(posedge clk) disable iff (!rst_n) head_done && !m_retire_valid |-> retire)
  else $error("atw_wr_retire: finished head band not retiring");

  a_retire_closed_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_retire_valid |-> new_band || current_index != band_head)
  else $error("atw_wr_retire: band %0d retired while it still takes tiles", m_retire_band);

  a_free_slot_idle :
  assert property (@(posedge clk) disable iff (!rst_n) free_slots_idle)
  else $error("atw_wr_retire: a slot with no band in it is valid or has bursts pending");

  a_pending_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> pending[b_slot] != 0)
  else $error("atw_wr_retire: response for slot %0d with no burst pending", b_slot);

  a_pending_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(pending[0]) <= MAX_WRITE_BURSTS && int'(pending[1]) <= MAX_WRITE_BURSTS
      && int'(pending[2]) <= MAX_WRITE_BURSTS && int'(pending[3]) <= MAX_WRITE_BURSTS)
  else $error("atw_wr_retire: pending burst count past its limit");

endmodule

bind atw_wr_retire atw_wr_retire_twins_chk u_atw_wr_retire_twins_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .tile_load           (tile_load),
    .tile_band           (tile_band),
    .tile_poison         (tile_poison),
    .tile_last_of_band   (tile_last_of_band),
    .emit                (emit),
    .emit_band_end       (emit_band_end),
    .b_error             (b_error),
    .b_fire              (b_fire),
    .b_slot              (b_slot),
    .pending             (slot_pending_reg),
    .slot_valid          (slot_valid_reg),
    .retire              (retire),
    .m_retire_valid      (m_retire_valid),
    .m_retire_band       (m_retire_band),
    .m_retire_read_error (m_retire_read_error),
    .m_retire_write_error(m_retire_write_error)
);
