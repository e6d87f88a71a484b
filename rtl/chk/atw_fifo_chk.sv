// Bound checker for atw_fifo handshakes, occupancy and ordering.
module atw_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic [          WIDTH-1:0] s_data,
    input logic                       m_valid,
    input logic                       m_ready,
    input logic [          WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] level
);

  localparam int POINTER_WIDTH = $clog2(DEPTH);
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1) + 1;  // one spare bit to show overflow

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // SCOREBOARD
  logic [WIDTH-1:0] expected_data[DEPTH];
  logic [POINTER_WIDTH-1:0] expected_head;
  logic [POINTER_WIDTH-1:0] expected_tail;
  logic [COUNT_WIDTH-1:0] expected_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_head  <= '0;
      expected_tail  <= '0;
      expected_count <= '0;
    end else begin
      if (push) begin
        expected_data[expected_tail] <= s_data;
        expected_tail <= (expected_tail == POINTER_WIDTH'(DEPTH - 1)) ? '0 : expected_tail + 1'b1;
      end
      if (pop) begin
        expected_head <= (expected_head == POINTER_WIDTH'(DEPTH - 1)) ? '0 : expected_head + 1'b1;
      end
      expected_count <= expected_count + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);
    end
  end

  // RESET
  a_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !s_ready && !m_valid && (level == 0))
  else $error("atw_fifo: handshake or level active after reset");

  // OCCUPANCY
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (int'(expected_count) < DEPTH))
  else $error("atw_fifo: push while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (expected_count != 0))
  else $error("atw_fifo: pop while empty");

  a_level_tracks_transfers :
  assert property (@(posedge clk) disable iff (!rst_n) COUNT_WIDTH'(level) == expected_count)
  else $error("atw_fifo: level %0d, expected %0d", level, expected_count);

  a_ready_when_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> s_ready == (int'(expected_count) != DEPTH))
  else $error("atw_fifo: s_ready does not match occupancy");

  a_valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == (expected_count != 0))
  else $error("atw_fifo: m_valid does not match occupancy");

  // ORDERING
  logic [WIDTH-1:0] expected_head_data;

  assign expected_head_data = expected_data[expected_head];

  a_data_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> m_data == expected_head_data)
  else $error("atw_fifo: popped %h, expected %h", m_data, expected_head_data);

  // HANDSHAKE STABILITY
  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ))
  else $error("atw_fifo: output dropped or changed before m_ready");

  a_input_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid && !s_ready |=> s_valid && $stable(
      s_data
  ))
  else $error("atw_fifo: sender dropped or changed s_data before s_ready");

endmodule

bind atw_fifo atw_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_atw_fifo_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .level  (level)
);
