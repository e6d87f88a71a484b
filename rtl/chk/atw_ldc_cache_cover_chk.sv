// Cover points of the lens corrector's cache: split pixels, full fill buffer and full queue.
module atw_ldc_cache_cover_chk #(
    parameter int MAX_READ_BURSTS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Entries of the front and of the tag stage
    input logic plan_valid,
    input logic plan_ready,
    input logic plan_last,
    input logic tag_fire,
    input logic tag_final,

    // Free fill entries
    input logic [$clog2(MAX_READ_BURSTS):0] free_count,

    // Entries into the request queue
    input logic entry_valid,
    input logic entry_ready,
    input logic entry_last
);

  localparam int ENTRIES_W = 2;

  wire entry_fire = entry_valid && entry_ready;

  // ENTRIES OF THE PIXEL IN PROGRESS
  logic [ENTRIES_W-1:0] entries_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      entries_reg <= '0;
    end else if (entry_fire) begin
      entries_reg <= entry_last ? '0 : entries_reg + 1'b1;
    end
  end

  // COVER POINTS
  // pixel in two entries
  c_pixel_in_two_entries :
  cover property (@(posedge clk) disable iff (!rst_n)
      entry_fire && entry_last && entries_reg == ENTRIES_W'(1));

  // pixel in three entries
  c_pixel_in_three_entries :
  cover property (@(posedge clk) disable iff (!rst_n)
      entry_fire && entry_last && entries_reg == ENTRIES_W'(2));

  // split for a slot collision
  c_split_for_collision :
  cover property (@(posedge clk) disable iff (!rst_n) plan_valid && plan_ready && !plan_last);

  // split for a short fill buffer
  c_split_for_free_entries :
  cover property (@(posedge clk) disable iff (!rst_n) tag_fire && !tag_final);

  // no free fill entry
  c_fill_entries_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) free_count == '0);

  // request queue full
  c_request_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) entry_valid && !entry_ready);

endmodule

bind atw_ldc_cache atw_ldc_cache_cover_chk #(
    .MAX_READ_BURSTS(MAX_READ_BURSTS)
) u_atw_ldc_cache_cover_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .plan_valid (plan_valid),
    .plan_ready (plan_ready),
    .plan_last  (plan_last),
    .tag_fire   (u_tag.c_fire),
    .tag_final  (u_tag.c_final),
    .free_count (free_count),
    .entry_valid(entry_valid),
    .entry_ready(entry_ready),
    .entry_last (entry_last)
);
