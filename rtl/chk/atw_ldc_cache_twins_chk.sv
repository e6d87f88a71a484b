// Concurrent twins of the formal properties of the corrector's fill entries and request queue.
module atw_ldc_cache_twins_chk #(
    parameter int MAX_READ_BURSTS = 32,
    parameter int FILL_ID_W = 5,
    parameter int POSITIONS = 12,
    parameter int ENTRY_W = 287,
    parameter int QUEUE_DEPTH = 256
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Fill entries
    input logic [          POSITIONS-1:0] alloc_mask,
    input logic [POSITIONS*FILL_ID_W-1:0] alloc_id,
    input logic [            FILL_ID_W:0] free_count,
    input logic [POSITIONS*FILL_ID_W-1:0] free_candidate,
    input logic                           fill_done_valid,
    input logic [          FILL_ID_W-1:0] fill_done_id,
    input logic                           fill_done_error,
    input logic                           commit_valid,
    input logic                           commit_free,
    input logic [          FILL_ID_W-1:0] commit_id,
    input logic [     (1<<FILL_ID_W)-1:0] flush_free,
    input logic [     (1<<FILL_ID_W)-1:0] fill_busy,
    input logic [     (1<<FILL_ID_W)-1:0] fill_done_state,
    input logic [     (1<<FILL_ID_W)-1:0] fill_error_state,
    input logic                           fill_empty,

    // Request queue
    input logic               entry_valid,
    input logic               entry_ready,
    input logic [ENTRY_W-1:0] entry_data,
    input logic               head_valid,
    input logic               head_ready,
    input logic [ENTRY_W-1:0] head_data,
    input logic               queue_empty
);

  localparam int RING = 1 << FILL_ID_W;
  localparam int SCOREBOARD = 512;  // above the queue's depth plus its head buffer
  localparam int SCOREBOARD_W = $clog2(SCOREBOARD);

  // FILL ENTRY SHADOW
  logic [     RING-1:0] allocate;
  logic [     RING-1:0] release_mask;
  logic [     RING-1:0] busy;
  logic [     RING-1:0] done_taken;
  logic [     RING-1:0] error_taken;
  logic [          7:0] busy_count;
  logic                 transit_valid;
  logic [FILL_ID_W-1:0] transit_id;
  logic                 transit_error;
  logic                 flush_last;

  always_comb begin
    allocate = '0;
    for (int position = 0; position < POSITIONS; position++) begin
      if (alloc_mask[position]) begin
        allocate[alloc_id[position*FILL_ID_W+:FILL_ID_W]] = 1'b1;
      end
    end
    release_mask = flush_free;
    if (commit_free) begin
      release_mask[commit_id] = 1'b1;
    end
    busy_count = '0;
    for (int id = 0; id < RING; id++) begin
      busy_count = busy_count + 8'(busy[id]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy          <= '0;
      done_taken    <= '0;
      error_taken   <= '0;
      transit_valid <= 1'b0;
      flush_last    <= 1'b0;
    end else begin
      busy          <= (busy | allocate) & ~release_mask;
      done_taken    <= done_taken & ~release_mask;
      error_taken   <= error_taken & ~release_mask;
      transit_valid <= fill_done_valid;
      flush_last    <= flush;
      if (transit_valid) begin
        done_taken[transit_id]  <= 1'b1;
        error_taken[transit_id] <= transit_error;
      end
    end
    if (fill_done_valid) begin
      transit_id    <= fill_done_id;
      transit_error <= fill_done_error;
    end
  end

  // FREE LIST
  logic [POSITIONS-1:0] candidate_busy;
  logic [POSITIONS-1:0] candidate_range;
  logic [POSITIONS-1:0] candidate_repeat;

  always_comb begin
    candidate_busy   = '0;
    candidate_range  = '0;
    candidate_repeat = '0;
    for (int rank = 0; rank < POSITIONS; rank++) begin
      if (rank < int'(free_count)) begin
        candidate_busy[rank]  = busy[free_candidate[rank*FILL_ID_W+:FILL_ID_W]];
        candidate_range[rank] = int'(free_candidate[rank*FILL_ID_W+:FILL_ID_W]) >= MAX_READ_BURSTS;
        for (int other = 0; other < rank; other++) begin
          if (free_candidate[rank*FILL_ID_W+:FILL_ID_W] == free_candidate[other*FILL_ID_W+:FILL_ID_W])
          begin
            candidate_repeat[rank] = 1'b1;
          end
        end
      end
    end
  end

  // CHECK BITS
  // Each property samples one bit computed here, because wide operands in a property slow
  // the simulation down several times.
  logic candidates_ok;
  logic drain_count_ok;
  logic busy_ok;
  logic done_state_ok;
  logic empty_ok;
  logic drain_end_ok;

  always_comb begin
    candidates_ok = candidate_busy == '0 && candidate_range == '0 && candidate_repeat == '0;
    drain_count_ok = !flush || int'(free_count) + int'(busy_count) <= MAX_READ_BURSTS;
    busy_ok = fill_busy == busy;
    done_state_ok = fill_done_state == done_taken && (fill_error_state & ~done_taken) == '0
        && (fill_error_state & done_taken) == (error_taken & done_taken);
    empty_ok = !fill_empty || (busy == '0 && !transit_valid);
    drain_end_ok = !(flush_last && !flush) || busy == '0;
  end

  a_candidates_free :
  assert property (@(posedge clk) disable iff (!rst_n) candidates_ok)
  else
    $error(
        "atw_ldc_cache: free list offers a busy, repeated or out-of-range entry (%b %b %b)",
        candidate_busy,
        candidate_range,
        candidate_repeat
    );

  a_free_count_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) drain_count_ok)
  else $error("atw_ldc_cache: %0d entries listed free with %0d busy", free_count, busy_count);

  // LIFE CYCLE
  a_busy_matches :
  assert property (@(posedge clk) disable iff (!rst_n) busy_ok)
  else $error("atw_ldc_cache: busy fill entries %b, expected %b", fill_busy, busy);

  a_commit_honoured :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid && !flush |-> commit_free)
  else $error("atw_ldc_cache: commit of fill entry %0d dropped outside flush", commit_id);

  a_done_state :
  assert property (@(posedge clk) disable iff (!rst_n) done_state_ok)
  else $error("atw_ldc_cache: fill done state %b, expected %b", fill_done_state, done_taken);

  a_fill_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty_ok)
  else $error("atw_ldc_cache: fill entries reported empty while %b busy", busy);

  a_drain_frees_all :
  assert property (@(posedge clk) disable iff (!rst_n) drain_end_ok)
  else $error("atw_ldc_cache: drain ended with fill entries %b busy", busy);

  // QUEUE ORDER
  // Every entry leaves the queue once, in the order it entered, unchanged.
  bit   [     ENTRY_W-1:0] scoreboard                              [SCOREBOARD];
  logic [SCOREBOARD_W-1:0] scoreboard_head;
  logic [SCOREBOARD_W-1:0] scoreboard_tail;
  logic [  SCOREBOARD_W:0] scoreboard_count;
  wire                     entry_fire = entry_valid && entry_ready;
  wire                     head_fire = head_valid && head_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scoreboard_head  <= '0;
      scoreboard_tail  <= '0;
      scoreboard_count <= '0;
    end else begin
      if (entry_fire) begin
        scoreboard[scoreboard_tail] <= entry_data;
        scoreboard_tail <= scoreboard_tail + 1'b1;
      end
      if (head_fire) begin
        scoreboard_head <= scoreboard_head + 1'b1;
      end
      scoreboard_count <= scoreboard_count + (SCOREBOARD_W + 1)'(entry_fire)
          - (SCOREBOARD_W + 1)'(head_fire);
    end
  end

  // The compare is made here, so that the property samples one bit rather than the
  // scoreboard, which made the simulation several times slower.
  logic order_kept;

  always_comb begin
    order_kept = !head_fire || (scoreboard_count != '0 && head_data == scoreboard[scoreboard_head]);
  end

  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_kept)
  else $error("atw_ldc_cache: request queue entry out of order or changed");

  a_queue_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_empty == (scoreboard_count == '0) && int'(scoreboard_count) <= QUEUE_DEPTH + 4)
  else $error("atw_ldc_cache: request queue empty flag with %0d entries held", scoreboard_count);

endmodule

bind atw_ldc_cache atw_ldc_cache_twins_chk #(
    .MAX_READ_BURSTS(MAX_READ_BURSTS),
    .FILL_ID_W      ($clog2(MAX_READ_BURSTS)),
    .POSITIONS      (POSITIONS),
    .ENTRY_W        (ENTRY_W),
    .QUEUE_DEPTH    (QUEUE_DEPTH)
) u_atw_ldc_cache_twins_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .alloc_mask      (alloc_mask),
    .alloc_id        (alloc_id),
    .free_count      (free_count),
    .free_candidate  (free_candidate),
    .fill_done_valid (fill_done_valid),
    .fill_done_id    (fill_done_id),
    .fill_done_error (fill_done_error),
    .commit_valid    (commit_valid),
    .commit_free     (commit_free),
    .commit_id       (commit_id),
    .flush_free      (flush_free),
    .fill_busy       (fill_busy),
    .fill_done_state (fill_done_state),
    .fill_error_state(fill_error_state),
    .fill_empty      (fill_empty),
    .entry_valid     (entry_valid),
    .entry_ready     (entry_ready),
    .entry_data      (entry_data),
    .head_valid      (head_valid),
    .head_ready      (head_ready),
    .head_data       (head_data),
    .queue_empty     (queue_empty)
);
