// Concurrent twins of the formal properties of fill bookkeeping.
`include "atw_defines.vh"
module atw_tcache_twins_chk #(
    parameter int MAX_READ_BURSTS = 32,
    parameter int FILL_ID_W = 5
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       entry_fire,
    input logic [                3:0] entry_miss,
    input logic [        FILL_ID_W:0] free_count,
    input logic                       s_beat_valid,
    input logic [      FILL_ID_W-1:0] s_beat_id,
    input logic                       s_beat_last,
    input logic                       free_valid,
    input logic [      FILL_ID_W-1:0] free_id,
    input logic [MAX_READ_BURSTS-1:0] complete
);

  logic [MAX_READ_BURSTS-1:0] last_seen;
  logic [FILL_ID_W:0] busy_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_seen  <= '0;
      busy_count <= '0;
    end else begin
      if (s_beat_valid && s_beat_last) begin
        last_seen[s_beat_id] <= 1'b1;
      end
      if (free_valid) begin
        last_seen[free_id] <= 1'b0;
      end
      busy_count <= busy_count + (entry_fire ? (FILL_ID_W + 1)'($countones(
          entry_miss
      )) : '0) - (FILL_ID_W + 1)'(free_valid);
    end
  end

  a_free_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(free_count) + int'(busy_count) == MAX_READ_BURSTS)
  else $error("atw_tcache: free list holds %0d entries with %0d busy", free_count, busy_count);

  a_complete_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) (complete & ~last_seen) == '0)
  else $error("atw_tcache: fill entry complete before its last beat");

endmodule

bind atw_tcache atw_tcache_twins_chk #(
    .MAX_READ_BURSTS(MAX_READ_BURSTS),
    .FILL_ID_W      ($clog2(MAX_READ_BURSTS))
) u_atw_tcache_twins_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .entry_fire  (entry_valid && entry_ready),
    .entry_miss  (entry_miss),
    .free_count  (u_tag.free_count_reg),
    .s_beat_valid(s_beat_valid),
    .s_beat_id   (s_beat_id),
    .s_beat_last (s_beat_last),
    .free_valid  (free_valid),
    .free_id     (free_id),
    .complete    (u_data.complete_reg)
);
