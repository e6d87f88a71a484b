// Bound checker for atw_ldc_cache handshakes, fill-entry life cycle, queue bounds and pixel entries.
`include "atw_ldc_defines.vh"

module atw_ldc_cache_chk #(
    parameter int MAX_READ_BURSTS = 32,
    parameter int FILL_ID_W = 5,
    parameter int POSITIONS = 12,
    parameter int QUEUE_DEPTH = 256,
    parameter int QUEUE_LEVEL_W = 9
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic dir_clear,

    input logic                                        coord_valid,
    input logic                                        coord_ready,
    input logic [`ATW_LDC_CHANNELS*`ATW_LDC_POS_W-1:0] coord_u,
    input logic [`ATW_LDC_CHANNELS*`ATW_LDC_POS_W-1:0] coord_v,
    input logic                                        coord_sof,
    input logic                                        coord_eol,
    input logic                                        coord_eof,
    input logic                                        coord_poison,

    input logic                              fill_req_valid,
    input logic                              fill_req_ready,
    input logic [             FILL_ID_W-1:0] fill_req_id,
    input logic [   `ATW_LDC_LINE_ROW_W-1:0] fill_req_row,
    input logic [`ATW_LDC_LINE_COLUMN_W-1:0] fill_req_column,
    input logic                              fill_beat_valid,
    input logic [             FILL_ID_W-1:0] fill_beat_id,
    input logic                              fill_done_valid,
    input logic [             FILL_ID_W-1:0] fill_done_id,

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
    input logic                                         cache_idle,

    // internal
    input logic [          POSITIONS-1:0] alloc_mask,
    input logic [POSITIONS*FILL_ID_W-1:0] alloc_id,
    input logic                           commit_free,
    input logic [          FILL_ID_W-1:0] commit_id,
    input logic [     (1<<FILL_ID_W)-1:0] flush_free,
    input logic [            FILL_ID_W:0] free_count,
    input logic                           entry_valid,
    input logic                           entry_ready,
    input logic [      QUEUE_LEVEL_W-1:0] queue_level,
    input logic                           head_valid,
    input logic                           head_ready,
    input logic                           tag_busy,
    input logic                           plan_busy,
    input logic [          POSITIONS-1:0] bank_select,
    input logic [          POSITIONS-1:0] bank_write,
    input logic                           data_valid,
    input logic                           data_commit
);

  localparam int RING = 1 << FILL_ID_W;

  wire             request_fire = fill_req_valid && fill_req_ready;
  wire             texel_fire = texel_valid && texel_ready;
  wire             entry_fire = entry_valid && entry_ready;

  // FILL ENTRY SHADOW
  logic [RING-1:0] busy;
  logic [RING-1:0] requested;
  logic [RING-1:0] done;
  logic [RING-1:0] flushed;
  logic [RING-1:0] allocate;
  logic [RING-1:0] release_mask;
  logic            double_allocation;
  logic [     7:0] busy_count;

  always_comb begin
    allocate = '0;
    double_allocation = 1'b0;
    for (int position = 0; position < POSITIONS; position++) begin
      if (alloc_mask[position]) begin
        if (busy[alloc_id[position*FILL_ID_W+:FILL_ID_W]]
            || allocate[alloc_id[position*FILL_ID_W+:FILL_ID_W]]) begin
          double_allocation = 1'b1;
        end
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
      busy      <= '0;
      requested <= '0;
      done      <= '0;
      flushed   <= '0;
    end else begin
      busy <= (busy | allocate) & ~release_mask;
      requested <= requested & ~release_mask;
      done <= done & ~release_mask;
      flushed <= (flushed | (flush ? busy : '0)) & ~release_mask;
      if (request_fire) begin
        requested[fill_req_id] <= 1'b1;
      end
      if (fill_done_valid) begin
        done[fill_done_id] <= 1'b1;
      end
    end
  end

  // FILL ENTRY LIFE CYCLE
  a_no_double_allocation :
  assert property (@(posedge clk) disable iff (!rst_n) !double_allocation)
  else $error("atw_ldc_cache: fill entry allocated while in use");

  logic [RING-1:0] beyond_entries;

  always_comb begin
    for (int id = 0; id < RING; id++) begin
      beyond_entries[id] = id >= MAX_READ_BURSTS;
    end
  end

  a_allocation_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) (allocate & beyond_entries) == '0)
  else $error("atw_ldc_cache: fill entry allocated beyond MAX_READ_BURSTS");

  a_no_allocation_under_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> alloc_mask == '0)
  else $error("atw_ldc_cache: fill entry allocated under flush");

  a_busy_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(busy_count) <= MAX_READ_BURSTS
       && int'(busy_count) + int'(free_count) == MAX_READ_BURSTS) || flush)
  else $error("atw_ldc_cache: %0d fill entries in use and %0d free", busy_count, free_count);

  a_request_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_fire |-> busy[fill_req_id] && !requested[fill_req_id])
  else $error("atw_ldc_cache: fill request %0d for a free or already requested entry", fill_req_id);

  a_beat_for_open_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_beat_valid |-> busy[fill_beat_id] && requested[fill_beat_id] && !done[fill_beat_id])
  else $error("atw_ldc_cache: beat for fill entry %0d that is not waiting for data", fill_beat_id);

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_done_valid |-> busy[fill_done_id] && requested[fill_done_id] && !done[fill_done_id])
  else
    $error(
        "atw_ldc_cache: fill_done for entry %0d that is free, unrequested or done", fill_done_id
    );

  a_commit_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_free |-> busy[commit_id] && done[commit_id] && !flush)
  else $error("atw_ldc_cache: commit of fill entry %0d that is free or not done", commit_id);

  a_flush_free_only_flushed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (flush_free & ~(busy & (done | ~requested))) == '0 && (flush || flush_free == '0))
  else $error("atw_ldc_cache: fill entry freed under flush before its fill_done");

  // Outside flush the only way to free an entry is its commit, so an idle cache has committed
  // every fill it allocated.
  a_idle_all_freed :
  assert property (@(posedge clk) disable iff (!rst_n) cache_idle && !flush |-> busy == '0)
  else $error("atw_ldc_cache: idle with fill entries in use");

  wire  [RING-1:0] flushed_now = flushed | (flush ? busy : '0);
  logic [RING-1:0] commit_mask;

  always_comb begin
    commit_mask = '0;
    if (commit_free) begin
      commit_mask[commit_id] = 1'b1;
    end
  end

  a_committed_unless_flushed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (release_mask & ~flushed_now & ~commit_mask) == '0)
  else $error("atw_ldc_cache: fill entry freed without its commit outside flush");

  // QUEUE
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(queue_level) <= QUEUE_DEPTH && !(entry_fire && int'(queue_level) == QUEUE_DEPTH))
  else $error("atw_ldc_cache: request queue overflow");

  // Entries held by the queue, its RAM and its head buffer together.
  wire head_pop = head_valid && head_ready;
  logic [9:0] queued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      queued <= queued + 10'(entry_fire) - 10'(head_pop);
    end
  end

  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> queued != '0)
  else $error("atw_ldc_cache: request queue popped while empty");

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(queued) <= QUEUE_DEPTH + 4)
  else $error("atw_ldc_cache: %0d entries queued", queued);

  a_no_entry_under_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !entry_valid)
  else $error("atw_ldc_cache: entry queued under flush");

  // PIXEL ENTRIES
  logic [`ATW_LDC_CHANNELS-1:0] channels_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      channels_seen <= '0;
    end else if (texel_fire) begin
      channels_seen <= texel_last ? '0 : (channels_seen | texel_channels);
    end
  end

  a_entry_channels :
  assert property (@(posedge clk) disable iff (!rst_n)
      texel_valid |-> texel_channels != '0 && (texel_channels & channels_seen) == '0
      && (texel_last == ((texel_channels | channels_seen) == 3'b111)))
  else
    $error(
        "atw_ldc_cache: texel entry channels %b after %b, last %b",
        texel_channels,
        channels_seen,
        texel_last
    );

  a_nothing_under_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !texel_valid && !fill_req_valid)
  else $error("atw_ldc_cache: output presented under flush");

  // HANDSHAKES
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n |=> !coord_ready && !fill_req_valid && !texel_valid && cache_idle)
  else $error("atw_ldc_cache: handshake active or not idle after reset");

  a_coord_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      coord_valid && !coord_ready && !flush |=> flush || coord_valid && $stable(
      {coord_u, coord_v, coord_sof, coord_eol, coord_eof, coord_poison}
  ))
  else $error("atw_ldc_cache: coordinate dropped or changed before coord_ready");

  a_fill_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_req_valid && !fill_req_ready |=> flush || fill_req_valid && $stable(
      {fill_req_id, fill_req_row, fill_req_column}
  ))
  else $error("atw_ldc_cache: fill request dropped or changed before fill_req_ready");

  a_texel_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      texel_valid && !texel_ready |=> flush || texel_valid && $stable(
      {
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
  }
  ))
  else $error("atw_ldc_cache: texel entry dropped or changed before texel_ready");

  a_dir_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dir_clear |-> !tag_busy && !flush)
  else $error("atw_ldc_cache: directory cleared with lookups in flight");

  a_idle_means_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      cache_idle |-> !plan_busy && !tag_busy && queued == '0)
  else $error("atw_ldc_cache: idle while holding work");

  // BANK CONTROL COPIES
  a_bank_select_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bank_select != '0 |-> data_valid)
  else $error("atw_ldc_cache: a bank selected with no data-side operation");

  a_bank_write_copies :
  assert property (@(posedge clk) disable iff (!rst_n) bank_write == {POSITIONS{data_commit}})
  else $error("atw_ldc_cache: the banks' write flags differ from the data side's commit");

endmodule

bind atw_ldc_cache atw_ldc_cache_chk #(
    .MAX_READ_BURSTS(MAX_READ_BURSTS),
    .FILL_ID_W      ($clog2(MAX_READ_BURSTS)),
    .POSITIONS      (12),
    .QUEUE_DEPTH    (256),
    .QUEUE_LEVEL_W  (9)
) u_atw_ldc_cache_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .dir_clear      (dir_clear),
    .coord_valid    (coord_valid),
    .coord_ready    (coord_ready),
    .coord_u        (coord_u),
    .coord_v        (coord_v),
    .coord_sof      (coord_sof),
    .coord_eol      (coord_eol),
    .coord_eof      (coord_eof),
    .coord_poison   (coord_poison),
    .fill_req_valid (fill_req_valid),
    .fill_req_ready (fill_req_ready),
    .fill_req_id    (fill_req_id),
    .fill_req_row   (fill_req_row),
    .fill_req_column(fill_req_column),
    .fill_beat_valid(fill_beat_valid),
    .fill_beat_id   (fill_beat_id),
    .fill_done_valid(fill_done_valid),
    .fill_done_id   (fill_done_id),
    .texel_valid    (texel_valid),
    .texel_ready    (texel_ready),
    .texel_quad     (texel_quad),
    .texel_fx       (texel_fx),
    .texel_fy       (texel_fy),
    .texel_channels (texel_channels),
    .texel_inside   (texel_inside),
    .texel_poison   (texel_poison),
    .texel_last     (texel_last),
    .texel_sof      (texel_sof),
    .texel_eol      (texel_eol),
    .texel_eof      (texel_eof),
    .cache_idle     (cache_idle),
    .alloc_mask     (alloc_mask),
    .alloc_id       (alloc_id),
    .commit_free    (commit_free),
    .commit_id      (commit_id),
    .flush_free     (flush_free),
    .free_count     (free_count),
    .entry_valid    (entry_valid),
    .entry_ready    (entry_ready),
    .queue_level    (u_queue.level_reg),
    .head_valid     (head_valid),
    .head_ready     (head_ready),
    .tag_busy       (!u_tag.empty),
    .plan_busy      (!u_plan.empty),
    .bank_select    (u_data.op2_bank_select),
    .bank_write     (u_data.op2_bank_write),
    .data_valid     (u_data.op2_valid_reg),
    .data_commit    (u_data.op2_commit_reg)
);
