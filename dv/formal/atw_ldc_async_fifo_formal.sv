// Formal harness for the corrector's output FIFO across two free clocks.
module atw_ldc_async_fifo_formal #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 4,
    parameter int SYNC_STAGES = 2,
    parameter bit [3:0] CHECKS = 4'b1111,  // Gray steps, order, no hidden entry or room
    parameter bit BRIDGE = 1'b0,  // resets through the reset crossing
    parameter int POWER_UP_CYCLES = 0,  // edges of each clock in the power-up reset
    parameter int SETTLE_CYCLES = 3  // quiet edges after which a crossing has settled
) (
    input logic clk,
    input logic display_clk,

    // Reset requests, taken on each side's own clock
    input logic rst_n_request,
    input logic display_rst_n_request,

    // Choices of the reset contract: when an end joins the other's reset and
    // when it clears its pointer
    input logic clk_notice,
    input logic display_notice,
    input logic clk_clear_choice,
    input logic display_clear_choice,

    // Write side
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,

    // Read side
    input logic m_ready,

    // Choice of the watched entry
    input logic pick
);

  localparam int POINTER_W = $clog2(DEPTH) + 1;
  localparam int COUNT_W = POINTER_W + 1;
  localparam int QUIET_W = $clog2(SETTLE_CYCLES + 1);

  // RESETS
  // Both resets are low at power-up and synchronous to their own clock, and
  // each can be asserted alone for any number of cycles. With BRIDGE set,
  // they reach the FIFO's ends through the reset crossing. Otherwise the ends
  // follow the crossing's contract directly, as below.
  logic write_rst_n;
  logic write_clear;
  logic read_rst_n;
  logic read_clear;

  generate
    if (BRIDGE) begin : gen_bridge
      // The first release of either reset waits until both clocks have run
      // POWER_UP_CYCLES edges with both resets low.
      logic                                 rst_n = 1'b0;
      logic                                 display_rst_n = 1'b0;
      logic                                 display_reset_active;
      logic [$clog2(POWER_UP_CYCLES+1)-1:0] clk_edges = '0;
      logic [$clog2(POWER_UP_CYCLES+1)-1:0] display_edges = '0;
      logic                                 powered;

      assign powered = int'(clk_edges) >= POWER_UP_CYCLES && int'(display_edges) >= POWER_UP_CYCLES;

      always_ff @(posedge clk) begin
        if (int'(clk_edges) < POWER_UP_CYCLES) clk_edges <= clk_edges + 1'b1;
        rst_n <= rst_n_request && powered;
      end

      always_ff @(posedge display_clk) begin
        if (int'(display_edges) < POWER_UP_CYCLES) display_edges <= display_edges + 1'b1;
        display_rst_n <= display_rst_n_request && powered;
      end

      atw_ldc_reset_bridge #(
          .SYNC_STAGES(SYNC_STAGES)
      ) u_bridge (
          .clk                 (clk),
          .rst_n               (rst_n),
          .display_clk         (display_clk),
          .display_rst_n       (display_rst_n),
          .clk_pair_rst_n      (write_rst_n),
          .clk_pair_clear      (write_clear),
          .display_pair_rst_n  (read_rst_n),
          .display_pair_clear  (read_clear),
          .display_reset_active(display_reset_active)
      );
    end else begin : gen_contract
      // A reset on either side starts an episode, which the other end joins
      // at one of its later edges. An end clears its pointer only while the
      // other end is in reset, and leaves reset once its own reset is
      // released and both ends have cleared in the episode.
      logic       write_in_reset = 1'b1;
      logic       read_in_reset = 1'b1;
      logic [1:0] write_episode = '0;
      logic [1:0] read_episode = '0;
      logic       write_cleared = 1'b0;
      logic       read_cleared = 1'b0;
      logic       write_join;  // the read end has started a later episode
      logic       read_join;
      logic       same_episode;

      assign write_join   = read_episode == write_episode + 1'b1;
      assign read_join    = write_episode == read_episode + 1'b1;
      assign same_episode = write_episode == read_episode;
      assign write_clear  = write_in_reset && read_in_reset && clk_clear_choice;
      assign read_clear   = read_in_reset && write_in_reset && display_clear_choice;

      always_ff @(posedge clk) begin
        if (!write_in_reset) begin
          if (!rst_n_request || (write_join && clk_notice)) begin
            write_in_reset <= 1'b1;
            write_cleared  <= 1'b0;
            write_episode  <= write_join ? read_episode : write_episode + 1'b1;
          end
        end else begin
          if (write_join) begin
            write_cleared <= 1'b0;
            write_episode <= read_episode;
          end else if (write_clear) begin
            write_cleared <= 1'b1;
          end
          if (rst_n_request && same_episode && write_cleared && read_cleared) begin
            write_in_reset <= 1'b0;
          end
        end
      end

      always_ff @(posedge display_clk) begin
        if (!read_in_reset) begin
          if (!display_rst_n_request || (read_join && display_notice)) begin
            read_in_reset <= 1'b1;
            read_cleared  <= 1'b0;
            read_episode  <= read_join ? write_episode : read_episode + 1'b1;
          end
        end else begin
          if (read_join) begin
            read_cleared <= 1'b0;
            read_episode <= write_episode;
          end else if (read_clear) begin
            read_cleared <= 1'b1;
          end
          if (display_rst_n_request && same_episode && read_cleared && write_cleared) begin
            read_in_reset <= 1'b0;
          end
        end
      end

      assign write_rst_n = !write_in_reset;
      assign read_rst_n  = !read_in_reset;
    end
  endgenerate

  // DESIGN UNDER PROOF
  logic             s_ready;
  logic             m_valid;
  logic [WIDTH-1:0] m_data;

  atw_ldc_async_fifo #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) dut (
      .write_clk  (clk),
      .write_rst_n(write_rst_n),
      .write_clear(write_clear),
      .s_valid    (s_valid),
      .s_ready    (s_ready),
      .s_data     (s_data),
      .read_clk   (display_clk),
      .read_rst_n (read_rst_n),
      .read_clear (read_clear),
      .m_valid    (m_valid),
      .m_ready    (m_ready),
      .m_data     (m_data)
  );

  // ENTRY MODEL
  // Entries are numbered from the last reset of their own end. Both ends
  // reset together, so while both run the numbers refer to the same entries.
  logic               push;
  logic               pop;
  logic               both_running;
  logic [COUNT_W-1:0] pushed = '0;
  logic [COUNT_W-1:0] popped = '0;
  logic [COUNT_W-1:0] level;

  assign push         = s_valid && s_ready;
  assign pop          = m_valid && m_ready;
  assign both_running = write_rst_n && read_rst_n;
  assign level        = pushed - popped;

  always_ff @(posedge clk) begin
    if (!write_rst_n) pushed <= '0;
    else pushed <= pushed + COUNT_W'(push);
  end

  always_ff @(posedge display_clk) begin
    if (!read_rst_n) popped <= '0;
    else popped <= popped + COUNT_W'(pop);
  end

  // One entry, chosen freely, is watched from its write to its read.
  logic               watched = 1'b0;
  logic               watched_read = 1'b0;
  logic [COUNT_W-1:0] watched_number;
  logic [  WIDTH-1:0] watched_data;
  logic               watched_at_head;

  assign watched_at_head = watched && !watched_read && popped == watched_number;

  always_ff @(posedge clk) begin
    if (!write_rst_n) begin
      watched <= 1'b0;
    end else if (push && pick && !watched) begin
      watched        <= 1'b1;
      watched_number <= pushed;
      watched_data   <= s_data;
    end
  end

  always_ff @(posedge display_clk) begin
    if (!read_rst_n) watched_read <= 1'b0;
    else if (pop && watched_at_head) watched_read <= 1'b1;
  end

  // Quiet time of each end, counted on the other end's clock. The count
  // restarts while either end is in reset. A handshake offered in the step of
  // the other clock's edge restarts it too, because that edge samples the
  // count from before the handshake.
  logic [COUNT_W-1:0] pushed_seen = '0;
  logic [COUNT_W-1:0] popped_seen = '0;
  logic [QUIET_W-1:0] write_quiet = '0;  // display edges since the last push
  logic [QUIET_W-1:0] read_quiet = '0;  // clk edges since the last pop
  logic               write_settled;
  logic               read_settled;

  always_ff @(posedge display_clk) begin
    pushed_seen <= pushed;
    if (!read_rst_n || !write_rst_n || push || pushed != pushed_seen) begin
      write_quiet <= '0;
    end else if (write_quiet != '1) begin
      write_quiet <= write_quiet + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    popped_seen <= popped;
    if (!write_rst_n || !read_rst_n || pop || popped != popped_seen) begin
      read_quiet <= '0;
    end else if (read_quiet != '1) begin
      read_quiet <= read_quiet + 1'b1;
    end
  end

  assign write_settled = int'(write_quiet) >= SETTLE_CYCLES && pushed == pushed_seen;
  assign read_settled  = int'(read_quiet) >= SETTLE_CYCLES && popped == popped_seen;

  // POINTER HISTORY
  // Each pointer as it was before the last edge of its clock, and whether
  // the far end was in reset then
  logic                 write_edge_seen = 1'b0;
  logic                 read_edge_seen = 1'b0;
  logic [POINTER_W-1:0] write_gray_previous;
  logic [POINTER_W-1:0] read_gray_previous;
  logic                 read_held_previous;
  logic                 write_held_previous;

  always_ff @(posedge clk) begin
    write_edge_seen     <= 1'b1;
    write_gray_previous <= dut.write_gray_reg;
    read_held_previous  <= !read_rst_n;
  end

  always_ff @(posedge display_clk) begin
    read_edge_seen      <= 1'b1;
    read_gray_previous  <= dut.read_gray_reg;
    write_held_previous <= !write_rst_n;
  end

  // PROPERTIES
  always_comb begin
    // Gray pointers move one bit per clock. The only other change is the
    // clear to zero, and it comes only while the far end is held in reset.
    if (CHECKS[0] && write_edge_seen) begin
      assert ($countones(dut.write_gray_reg ^ write_gray_previous) <= 1 ||
              (dut.write_gray_reg == '0 && read_held_previous));
    end
    if (CHECKS[0] && read_edge_seen) begin
      assert ($countones(dut.read_gray_reg ^ read_gray_previous) <= 1 ||
              (dut.read_gray_reg == '0 && write_held_previous));
    end

    // Each entry is read once, in order, and only after it was written
    if (CHECKS[1] && both_running) begin
      assert (level <= DEPTH);
      if (m_valid) assert (level != 0);
      if (s_ready) assert (level < DEPTH);
      if (m_valid && watched_at_head) assert (m_data == watched_data);
      if (watched && !watched_read) assert (COUNT_W'(watched_number - popped) < level);
    end

    // No entry stays hidden, and no room stays unused, once the other end
    // has been quiet
    if (CHECKS[2] && both_running && write_settled && level != 0) begin
      assert (m_valid);
    end
    if (CHECKS[3] && both_running && read_settled && level != DEPTH) begin
      assert (s_ready);
    end
  end

  // REACHABILITY
  localparam int LAPS_W = POINTER_W + 1;

  logic [LAPS_W-1:0] pushes_since_reset = '0;
  logic [LAPS_W-1:0] pops_since_reset = '0;
  logic              reset_with_entries = 1'b0;

  always_ff @(posedge clk) begin
    if (!write_rst_n) pushes_since_reset <= '0;
    else if (push && pushes_since_reset != '1) pushes_since_reset <= pushes_since_reset + 1'b1;
    if (!write_rst_n && level != 0) reset_with_entries <= 1'b1;
  end

  always_ff @(posedge display_clk) begin
    if (!read_rst_n) pops_since_reset <= '0;
    else if (pop && pops_since_reset != '1) pops_since_reset <= pops_since_reset + 1'b1;
  end

  always_comb begin
    if (both_running) begin
      cover (s_valid && !s_ready && level == DEPTH && int'(pushes_since_reset) > 2 * DEPTH);
      cover (!m_valid && level == 0 && int'(pops_since_reset) > 2 * DEPTH);
      cover (watched_read);
      cover (reset_with_entries && pop);
    end
  end

endmodule
