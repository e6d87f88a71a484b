// Bound checker for atw_skid handshakes, occupancy and ordering.
module atw_skid_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  localparam int ENTRIES = 2;

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // SCOREBOARD
  logic [WIDTH-1:0] expected_data[ENTRIES];
  logic expected_head;
  logic expected_tail;
  logic [2:0] expected_count;  // room to show an overflow

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_head  <= 1'b0;
      expected_tail  <= 1'b0;
      expected_count <= '0;
    end else begin
      if (push) begin
        expected_data[expected_tail] <= s_data;
        expected_tail <= !expected_tail;
      end
      if (pop) begin
        expected_head <= !expected_head;
      end
      expected_count <= expected_count + 3'(push) - 3'(pop);
    end
  end

  // RESET
  a_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !s_ready && !m_valid)
  else $error("atw_skid: handshake active after reset");

  // OCCUPANCY
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (int'(expected_count) < ENTRIES))
  else $error("atw_skid: push while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (expected_count != 0))
  else $error("atw_skid: pop while empty");

  a_ready_when_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> s_ready == (int'(expected_count) < ENTRIES))
  else $error("atw_skid: s_ready does not match occupancy");

  a_valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == (expected_count != 0))
  else $error("atw_skid: m_valid does not match occupancy");

  // ORDERING
  logic [WIDTH-1:0] expected_head_data;

  assign expected_head_data = expected_data[expected_head];

  a_data_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> m_data == expected_head_data)
  else $error("atw_skid: popped %h, expected %h", m_data, expected_head_data);

  // HANDSHAKE STABILITY
  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ))
  else $error("atw_skid: output dropped or changed before m_ready");

  a_input_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid && !s_ready |=> s_valid && $stable(
      s_data
  ))
  else $error("atw_skid: sender dropped or changed s_data before s_ready");

endmodule

bind atw_skid atw_skid_chk #(
    .WIDTH(WIDTH)
) u_atw_skid_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);
