// Formal harness for the fill-entry life cycle in atw_ldc_cache_fill.
module atw_ldc_cache_fill_formal #(
    parameter int MAX_READ_BURSTS = 8,
    parameter int POSITIONS = 12,
    parameter int FILL_ID_W = $clog2(MAX_READ_BURSTS),
    parameter bit PROVE_LIST = 1'b1,  // free list and allocation
    parameter bit PROVE_LIFE = 1'b1  // request, completion and free of each entry
) (
    input logic clk,
    input logic flush,

    // Tag stage
    input logic [          POSITIONS-1:0] alloc_mask,
    input logic [POSITIONS*FILL_ID_W-1:0] alloc_id,
    input logic [            FILL_ID_W:0] alloc_count,
    input logic                           request_fire,
    input logic [          FILL_ID_W-1:0] request_id,

    // Fetch
    input logic                 fill_done_valid,
    input logic [FILL_ID_W-1:0] fill_done_id,
    input logic                 fill_done_error,

    // Data side
    input logic                 commit_valid,
    input logic [FILL_ID_W-1:0] commit_id
);

  localparam int RING = 1 << FILL_ID_W;
  localparam int COUNT_W = FILL_ID_W + 1;
  localparam int RANK_W = $clog2(POSITIONS + 1);

  // RESET
  logic rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  // DESIGN UNDER PROOF
  logic [               RING-1:0] done;
  logic [               RING-1:0] error;
  logic [            COUNT_W-1:0] free_count;
  logic [POSITIONS*FILL_ID_W-1:0] free_candidate;
  logic [               RING-1:0] busy;
  logic                           commit_free;
  logic [               RING-1:0] flush_free;
  logic                           empty;

  atw_ldc_cache_fill #(
      .MAX_READ_BURSTS(MAX_READ_BURSTS),
      .POSITIONS      (POSITIONS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .alloc_mask     (alloc_mask),
      .alloc_id       (alloc_id),
      .alloc_count    (alloc_count),
      .request_fire   (request_fire),
      .request_id     (request_id),
      .fill_done_valid(fill_done_valid),
      .fill_done_id   (fill_done_id),
      .fill_done_error(fill_done_error),
      .commit_valid   (commit_valid),
      .commit_id      (commit_id),
      .done           (done),
      .error          (error),
      .free_count     (free_count),
      .free_candidate (free_candidate),
      .busy           (busy),
      .commit_free    (commit_free),
      .flush_free     (flush_free),
      .empty          (empty)
  );

  // FILL ENTRY MODEL
  // An entry is allocated, requested once, completed once, then freed once,
  // by its commit outside flush or by the drain under it.
  logic [     RING-1:0] allocated_reg;
  logic [     RING-1:0] requested_reg;
  logic [     RING-1:0] completed_reg;  // fill done taken from fetch
  logic [     RING-1:0] done_seen_reg;  // completion shown on done
  logic [     RING-1:0] error_seen_reg;
  logic [     RING-1:0] allocate;
  logic [     RING-1:0] commit_mask;
  logic [     RING-1:0] released;
  logic                 allocate_twice;
  logic [    COUNT_W:0] allocated_count;
  logic                 transit_valid_reg;  // fill done on its way to done
  logic [FILL_ID_W-1:0] transit_id_reg;
  logic                 transit_error_reg;

  always_comb begin
    allocate = '0;
    allocate_twice = 1'b0;
    for (int position = 0; position < POSITIONS; position++) begin
      if (rst_n && alloc_mask[position]) begin
        if (allocated_reg[alloc_id[position*FILL_ID_W+:FILL_ID_W]]
            || allocate[alloc_id[position*FILL_ID_W+:FILL_ID_W]]) begin
          allocate_twice = 1'b1;
        end
        allocate[alloc_id[position*FILL_ID_W+:FILL_ID_W]] = 1'b1;
      end
    end
    commit_mask = '0;
    if (rst_n && commit_free) begin
      commit_mask[commit_id] = 1'b1;
    end
    released = rst_n ? (commit_mask | flush_free) : '0;
    allocated_count = '0;
    for (int id = 0; id < RING; id++) begin
      allocated_count = allocated_count + (COUNT_W + 1)'(allocated_reg[id]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated_reg     <= '0;
      requested_reg     <= '0;
      completed_reg     <= '0;
      done_seen_reg     <= '0;
      transit_valid_reg <= 1'b0;
    end else begin
      allocated_reg <= (allocated_reg | allocate) & ~released;
      requested_reg <= requested_reg & ~released;
      completed_reg <= completed_reg & ~released;
      done_seen_reg <= done_seen_reg & ~released;
      if (request_fire) begin
        requested_reg[request_id] <= 1'b1;
      end
      if (fill_done_valid) begin
        completed_reg[fill_done_id] <= 1'b1;
      end
      transit_valid_reg <= fill_done_valid;
      if (transit_valid_reg) begin
        done_seen_reg[transit_id_reg]  <= 1'b1;
        error_seen_reg[transit_id_reg] <= transit_error_reg;
      end
    end
    if (fill_done_valid) begin
      transit_id_reg    <= fill_done_id;
      transit_error_reg <= fill_done_error;
    end
  end

  // ENVIRONMENT
  // Tag stage: no allocation under flush, at most the free count, and the
  // allocated positions take the free candidates in rank order. A request
  // goes out once per allocation and never under flush.
  // Fetch: one fill done per request taken.
  // Data side: a commit outside flush is for a busy entry whose completion
  // was shown on done. The commit frees it, so a second commit breaks this.
  // Frame: flush, once raised, is held until the unit has shown empty under
  // it.
  logic [RANK_W-1:0] position_rank  [POSITIONS];
  logic [RANK_W-1:0] alloc_total;
  logic              flush_last_reg;
  logic              drained_reg;

  always_comb begin
    position_rank[0] = '0;
    for (int position = 1; position < POSITIONS; position++) begin
      position_rank[position] = position_rank[position-1] + RANK_W'(alloc_mask[position-1]);
    end
    alloc_total = position_rank[POSITIONS-1] + RANK_W'(alloc_mask[POSITIONS-1]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_last_reg <= 1'b0;
      drained_reg    <= 1'b0;
    end else begin
      flush_last_reg <= flush;
      drained_reg    <= flush && (drained_reg || empty);
    end
  end

  always_comb begin
    for (int position = 0; position < POSITIONS; position++) begin
      for (int candidate = 0; candidate < POSITIONS; candidate++) begin
        if (alloc_mask[position] && position_rank[position] == RANK_W'(candidate)) begin
          assume (alloc_id[position*FILL_ID_W+:FILL_ID_W]
              == free_candidate[candidate*FILL_ID_W+:FILL_ID_W]);
        end
      end
    end
    assume (int'(alloc_count) == int'(alloc_total));
    assume (int'(alloc_total) <= int'(free_count));
    if (!rst_n) begin
      assume (!flush);
    end
    if (flush) begin
      assume (alloc_mask == '0);
      assume (!request_fire);
    end
    if (flush_last_reg && !flush) begin
      assume (drained_reg);
    end
    if (request_fire) begin
      assume (allocated_reg[request_id] && !requested_reg[request_id]);
    end
    if (fill_done_valid) begin
      assume (allocated_reg[fill_done_id] && requested_reg[fill_done_id]
          && !completed_reg[fill_done_id]);
    end
    if (commit_valid && !flush) begin
      assume (allocated_reg[commit_id] && done_seen_reg[commit_id]);
    end
  end

  // FREE LIST AND ALLOCATION
  // No entry is allocated while busy or twice in a cycle, every candidate
  // the tag stage may take is free and distinct, and the list holds exactly
  // the free entries outside a drain. The candidate checks are also the
  // induction invariant of the ring.
  logic [RING-1:0] beyond_entries;

  always_comb begin
    for (int id = 0; id < RING; id++) begin
      beyond_entries[id] = id >= MAX_READ_BURSTS;
    end
  end

  always_comb begin
    if (rst_n && PROVE_LIST) begin
      assert (!allocate_twice);
      assert ((allocate & beyond_entries) == '0);
      assert (allocated_count <= MAX_READ_BURSTS);
      if (!flush) begin
        assert (int'(free_count) + int'(allocated_count) == MAX_READ_BURSTS);
      end else begin
        assert (int'(free_count) + int'(allocated_count) <= MAX_READ_BURSTS);
      end
      for (int rank_index = 0; rank_index < POSITIONS && rank_index < RING; rank_index++) begin
        if (rank_index < int'(free_count)) begin
          assert (free_candidate[rank_index*FILL_ID_W+:FILL_ID_W] < MAX_READ_BURSTS);
          assert (!allocated_reg[free_candidate[rank_index*FILL_ID_W+:FILL_ID_W]]);
          for (int other = 0; other < rank_index; other++) begin
            assert (free_candidate[rank_index*FILL_ID_W+:FILL_ID_W]
                != free_candidate[other*FILL_ID_W+:FILL_ID_W]);
          end
        end
      end

      // Induction invariants
      assert (dut.busy_reg == allocated_reg);
      assert (!drained_reg || flush_last_reg);
      if (drained_reg) begin
        assert (allocated_reg == '0);
        assert (int'(dut.free_count_reg) == MAX_READ_BURSTS);
      end
      assert (int'(dut.free_count_reg) <= MAX_READ_BURSTS);
      assert (dut.free_tail_reg == dut.free_head_reg + FILL_ID_W'(dut.free_count_reg));
    end
  end

  // LIFE CYCLE
  // An entry is freed only while busy, by its commit outside flush or by the
  // drain under it, and under flush only once its read is over or was never
  // taken. Every entry is free when a drain ends.
  always_comb begin
    if (rst_n && PROVE_LIFE) begin
      assert ((released & ~allocated_reg) == '0);
      assert (!(commit_free && flush));
      assert (!commit_valid || flush || commit_free);
      assert (flush || flush_free == '0);
      assert ((flush_free & ~(completed_reg | ~requested_reg)) == '0);
      assert (busy == allocated_reg);
      assert (done == done_seen_reg);
      assert ((error & ~done_seen_reg) == '0);
      assert ((error & done_seen_reg) == (error_seen_reg & done_seen_reg));
      assert (!empty || (allocated_reg == '0 && !transit_valid_reg));
      if (flush_last_reg && !flush) begin
        assert (allocated_reg == '0);
      end

      // Induction invariants
      assert (dut.done_valid_reg == transit_valid_reg);
      if (transit_valid_reg) begin
        assert (dut.done_id_reg == transit_id_reg);
        assert (allocated_reg[transit_id_reg] && completed_reg[transit_id_reg]
            && !done_seen_reg[transit_id_reg]);
      end
      assert (dut.requested_reg == requested_reg);
      assert ((requested_reg & ~allocated_reg) == '0);
      assert ((completed_reg & ~requested_reg) == '0);
      assert ((done_seen_reg & ~completed_reg) == '0);
      assert (!drained_reg || flush_last_reg);
      if (drained_reg) begin
        assert (allocated_reg == '0 && !transit_valid_reg);
      end
    end
  end

  // REACHABILITY
  logic [RING-1:0] committed_before_reg;
  logic            drain_freed_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed_before_reg <= '0;
      drain_freed_reg      <= 1'b0;
    end else begin
      committed_before_reg <= committed_before_reg | commit_mask;
      drain_freed_reg      <= flush && (drain_freed_reg || flush_free != '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (commit_free);
      cover ((allocate & committed_before_reg) != '0);
      cover (flush && (flush_free & completed_reg) != '0);
      cover (flush && (flush_free & ~requested_reg) != '0);
      cover (!flush && allocated_count == MAX_READ_BURSTS);
      cover (flush_last_reg && !flush && drain_freed_reg);
    end
  end

endmodule
