// Two-entry skid buffer that registers every output.
module atw_skid #(
    parameter WIDTH = 32
) (
    input              clk,
    input              rst_n,
    input              s_valid,
    output             s_ready,
    input  [WIDTH-1:0] s_data,
    output             m_valid,
    input              m_ready,
    output [WIDTH-1:0] m_data
);

  // CONTROL STATE
  reg              s_ready_reg;
  reg              s_ready_next;
  reg              m_valid_reg;
  reg              m_valid_next;
  reg              skid_valid_reg;
  reg              skid_valid_next;

  // DATA
  reg  [WIDTH-1:0] m_data_reg;
  reg  [WIDTH-1:0] m_data_next;
  reg  [WIDTH-1:0] skid_data_reg;
  reg  [WIDTH-1:0] skid_data_next;

  wire             push = s_valid && s_ready_reg;
  wire             pop = m_valid_reg && m_ready;

  // NEXT STATE
  always @(*) begin
    m_valid_next    = m_valid_reg;
    m_data_next     = m_data_reg;
    skid_valid_next = skid_valid_reg;
    skid_data_next  = skid_data_reg;

    if (!m_valid_reg || pop) begin
      if (skid_valid_reg) begin
        m_valid_next    = 1'b1;
        m_data_next     = skid_data_reg;
        skid_valid_next = 1'b0;
      end else begin
        m_valid_next = push;
        if (push) begin
          m_data_next = s_data;
        end
      end
    end else if (push) begin
      skid_valid_next = 1'b1;
      skid_data_next  = s_data;
    end

    s_ready_next = !skid_valid_next;
  end

  // REGISTERS
  // s_ready is held low in reset and rises one cycle after it, so no transfer
  // is taken while the sender may still be in reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      s_ready_reg    <= 1'b0;
      m_valid_reg    <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else begin
      s_ready_reg    <= s_ready_next;
      m_valid_reg    <= m_valid_next;
      skid_valid_reg <= skid_valid_next;
    end
  end

  always @(posedge clk) begin
    m_data_reg    <= m_data_next;
    skid_data_reg <= skid_data_next;
  end

  // OUTPUTS
  assign s_ready = s_ready_reg;
  assign m_valid = m_valid_reg;
  assign m_data  = m_data_reg;

endmodule
