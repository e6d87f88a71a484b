// Bound checker for the asynchronous FIFO's occupancy, pointers and ordering.
module atw_ldc_async_fifo_chk #(
    parameter int WIDTH = 26,
    parameter int DEPTH = 64
) (
    input logic                       write_clk,
    input logic                       write_rst_n,
    input logic                       write_clear,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic [          WIDTH-1:0] s_data,
    input logic                       read_clk,
    input logic                       read_rst_n,
    input logic                       read_clear,
    input logic                       m_valid,
    input logic                       m_ready,
    input logic [          WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] write_binary_reg,
    input logic [$clog2(DEPTH+1)-1:0] write_gray_reg,
    input logic [$clog2(DEPTH+1)-1:0] read_binary_reg,
    input logic [$clog2(DEPTH+1)-1:0] read_gray_reg
);

  localparam int POINTER_W = $clog2(DEPTH) + 1;
  localparam int ADDRESS_W = POINTER_W - 1;

  logic                 push;
  logic                 pop;
  logic                 both_running;
  logic [POINTER_W-1:0] occupancy;  // true level, from both live pointers

  assign push         = s_valid && s_ready;
  assign pop          = m_valid && m_ready;
  assign both_running = write_rst_n && read_rst_n;
  assign occupancy    = write_binary_reg - read_binary_reg;

  // OCCUPANCY
  // The live pointers are read across the clock boundary on purpose: the
  // synchronized copies may lag, but the true level must stay in range.
  a_no_write_when_full :
  assert property (@(posedge write_clk) disable iff (!write_rst_n || !read_rst_n) push |->
      int'(occupancy) < DEPTH)
  else $error("atw_ldc_async_fifo: write while full (level %0d)", occupancy);

  a_no_read_when_empty :
  assert property (@(posedge read_clk) disable iff (!write_rst_n || !read_rst_n) pop |->
      occupancy != 0)
  else $error("atw_ldc_async_fifo: read while empty");

  a_level_in_range :
  assert property (@(posedge write_clk) disable iff (!write_rst_n || !read_rst_n) both_running |->
      int'(occupancy) <= DEPTH)
  else $error("atw_ldc_async_fifo: level %0d past the depth", occupancy);

  // PREVIOUS CYCLE
  // Copies of the last sample in each domain. The stopped flags start low so that the first
  // edge, which has no earlier sample, checks nothing.
  logic [$clog2(DEPTH+1)-1:0] write_gray_prev_reg;
  logic [$clog2(DEPTH+1)-1:0] read_gray_prev_reg;
  /* verilator lint_off PROCASSINIT */
  logic                       write_stopped_reg = 1'b0;
  logic                       read_stopped_reg = 1'b0;
  logic                       write_clear_reg = 1'b0;
  logic                       read_clear_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic                       head_wait_reg;
  logic [          WIDTH-1:0] head_data_reg;

  always_ff @(posedge write_clk) begin
    write_gray_prev_reg <= write_gray_reg;
    write_stopped_reg   <= !write_rst_n;
    write_clear_reg     <= write_clear;
  end

  always_ff @(posedge read_clk) begin
    read_gray_prev_reg <= read_gray_reg;
    read_stopped_reg   <= !read_rst_n;
    read_clear_reg     <= read_clear;
    head_data_reg      <= m_data;
    if (!read_rst_n) begin
      head_wait_reg <= 1'b0;
    end else begin
      head_wait_reg <= m_valid && !m_ready;
    end
  end

  // GRAY POINTERS
  a_write_gray_matches :
  assert property (@(posedge write_clk) disable iff (!write_rst_n) write_gray_reg == (write_binary_reg ^ (write_binary_reg >> 1)))
  else $error("atw_ldc_async_fifo: write Gray pointer out of step with its count");

  a_read_gray_matches :
  assert property (@(posedge read_clk) disable iff (!read_rst_n) read_gray_reg == (read_binary_reg ^ (read_binary_reg >> 1)))
  else $error("atw_ldc_async_fifo: read Gray pointer out of step with its count");

  a_write_gray_one_bit :
  assert property (@(posedge write_clk) disable iff (!write_rst_n) $countones(
      write_gray_reg ^ write_gray_prev_reg
  ) <= 1)
  else $error("atw_ldc_async_fifo: write Gray pointer changed more than one bit");

  a_read_gray_one_bit :
  assert property (@(posedge read_clk) disable iff (!read_rst_n) $countones(
      read_gray_reg ^ read_gray_prev_reg
  ) <= 1)
  else $error("atw_ldc_async_fifo: read Gray pointer changed more than one bit");

  // A pointer may only jump back to zero once its running bit is already low.
  a_write_pointer_clears_stopped :
  assert property (@(posedge write_clk) write_gray_reg != write_gray_prev_reg && write_stopped_reg
      |-> write_clear_reg && write_gray_reg == '0)
  else $error("atw_ldc_async_fifo: write pointer moved while stopped");

  a_read_pointer_clears_stopped :
  assert property (@(posedge read_clk) read_gray_reg != read_gray_prev_reg && read_stopped_reg
      |-> read_clear_reg && read_gray_reg == '0)
  else $error("atw_ldc_async_fifo: read pointer moved while stopped");

  // RESET
  a_no_write_in_reset :
  assert property (@(posedge write_clk) !write_rst_n |-> !s_ready)
  else $error("atw_ldc_async_fifo: s_ready high in reset");

  a_no_read_in_reset :
  assert property (@(posedge read_clk) !read_rst_n |-> !m_valid)
  else $error("atw_ldc_async_fifo: m_valid high in reset");

  // ORDERING
  logic [WIDTH-1:0] written[DEPTH];

  always_ff @(posedge write_clk) begin
    if (push) begin
      written[write_binary_reg[ADDRESS_W-1:0]] <= s_data;
    end
  end

  a_read_data_in_order :
  assert property (@(posedge read_clk) disable iff (!write_rst_n || !read_rst_n) pop |->
      m_data == written[read_binary_reg[ADDRESS_W-1:0]])
  else $error("atw_ldc_async_fifo: read %h out of order", m_data);

  // ENTRIES BY NUMBER
  // Each end numbers its transfers from its own reset, without its pointers, and a copy of every
  // entry is kept by number. While both ends run, each read returns the entry of its number, none
  // is read before it is written, and none is written over. The level from the numbers also tells
  // whether an entry is hidden or room is left unused once the other end has been quiet for three
  // of this end's clocks, the time its pointer takes to cross and update full or empty.
  localparam int NUMBER_W = POINTER_W + 1;
  localparam int SETTLE_CYCLES = 3;

  logic [NUMBER_W-1:0] pushed_count;
  logic [NUMBER_W-1:0] popped_count;
  logic [NUMBER_W-1:0] pushed_seen_reg;
  logic [NUMBER_W-1:0] popped_seen_reg;
  logic [NUMBER_W-1:0] model_level;
  logic [WIDTH-1:0] numbered[2*DEPTH];
  logic [1:0] write_quiet_reg;  // read edges since the last write
  logic [1:0] read_quiet_reg;  // write edges since the last read

  assign model_level = pushed_count - popped_count;

  always_ff @(posedge write_clk) begin
    if (!write_rst_n) begin
      pushed_count <= '0;
    end else if (push) begin
      numbered[pushed_count[NUMBER_W-2:0]] <= s_data;
      pushed_count <= pushed_count + 1'b1;
    end
  end

  always_ff @(posedge read_clk) begin
    if (!read_rst_n) popped_count <= '0;
    else if (pop) popped_count <= popped_count + 1'b1;
  end

  always_ff @(posedge read_clk) begin
    pushed_seen_reg <= pushed_count;
    if (!read_rst_n || !write_rst_n || push || pushed_count != pushed_seen_reg) begin
      write_quiet_reg <= '0;
    end else if (write_quiet_reg != 2'd3) begin
      write_quiet_reg <= write_quiet_reg + 2'd1;
    end
  end

  always_ff @(posedge write_clk) begin
    popped_seen_reg <= popped_count;
    if (!write_rst_n || !read_rst_n || pop || popped_count != popped_seen_reg) begin
      read_quiet_reg <= '0;
    end else if (read_quiet_reg != 2'd3) begin
      read_quiet_reg <= read_quiet_reg + 2'd1;
    end
  end

  a_read_by_number :
  assert property (@(posedge read_clk) disable iff (!write_rst_n || !read_rst_n) pop |->
      model_level != '0 && int'(model_level) <= DEPTH
      && m_data == numbered[popped_count[NUMBER_W-2:0]])
  else $error("atw_ldc_async_fifo: read %0d out of order or ahead of its write", popped_count);

  a_write_by_number :
  assert property (@(posedge write_clk) disable iff (!write_rst_n || !read_rst_n) push |->
      int'(model_level) < DEPTH)
  else $error("atw_ldc_async_fifo: write %0d with %0d entries unread", pushed_count, model_level);

  a_no_hidden_entry :
  assert property (@(posedge read_clk) disable iff (!write_rst_n || !read_rst_n)
      int'(write_quiet_reg) >= SETTLE_CYCLES && pushed_count == pushed_seen_reg
      && model_level != '0 |-> m_valid)
  else $error("atw_ldc_async_fifo: %0d entries written but none shown", model_level);

  a_no_unused_room :
  assert property (@(posedge write_clk) disable iff (!write_rst_n || !read_rst_n)
      int'(read_quiet_reg) >= SETTLE_CYCLES && popped_count == popped_seen_reg
      && int'(model_level) != DEPTH |-> s_ready)
  else $error("atw_ldc_async_fifo: %0d entries held but s_ready low", model_level);

  // A pointer clears only while the far end is held in reset, so that end never samples the jump.
  // The edge flags start low, so that the first edge, which has no earlier sample, checks nothing.
  logic read_held_reg;
  logic write_held_reg;
  /* verilator lint_off PROCASSINIT */
  logic write_edge_reg = 1'b0;
  logic read_edge_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge write_clk) begin
    read_held_reg  <= !read_rst_n;
    write_edge_reg <= 1'b1;
  end

  always_ff @(posedge read_clk) begin
    write_held_reg <= !write_rst_n;
    read_edge_reg  <= 1'b1;
  end

  a_write_clear_far_held :
  assert property (@(posedge write_clk) write_edge_reg && $countones(
      write_gray_reg ^ write_gray_prev_reg
  ) > 1 |-> write_gray_reg == '0 && read_held_reg)
  else $error("atw_ldc_async_fifo: write pointer cleared while the read end runs");

  a_read_clear_far_held :
  assert property (@(posedge read_clk) read_edge_reg && $countones(
      read_gray_reg ^ read_gray_prev_reg
  ) > 1 |-> read_gray_reg == '0 && write_held_reg)
  else $error("atw_ldc_async_fifo: read pointer cleared while the write end runs");

  // HANDSHAKES
  // The head may drop without a read only when the write side stops.
  a_output_held :
  assert property (@(posedge read_clk) disable iff (!read_rst_n)
      head_wait_reg |-> m_valid && m_data == head_data_reg)
  else $error("atw_ldc_async_fifo: head dropped or changed before it was read");

  // COVERAGE
  c_full :
  cover property (@(posedge write_clk) disable iff (!write_rst_n) s_valid && !s_ready &&
      read_rst_n);

  c_empty_after_traffic :
  cover property (@(posedge read_clk) disable iff (!read_rst_n) pop ##1 !m_valid);

endmodule

bind atw_ldc_async_fifo atw_ldc_async_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_atw_ldc_async_fifo_chk (
    .write_clk       (write_clk),
    .write_rst_n     (write_rst_n),
    .write_clear     (write_clear),
    .s_valid         (s_valid),
    .s_ready         (s_ready),
    .s_data          (s_data),
    .read_clk        (read_clk),
    .read_rst_n      (read_rst_n),
    .read_clear      (read_clear),
    .m_valid         (m_valid),
    .m_ready         (m_ready),
    .m_data          (m_data),
    .write_binary_reg(write_binary_reg),
    .write_gray_reg  (write_gray_reg),
    .read_binary_reg (read_binary_reg),
    .read_gray_reg   (read_gray_reg)
);
