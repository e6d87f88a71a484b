// Formal harness for entry order through the lens corrector's request queue.
module atw_ldc_cache_queue_formal #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 2
) (
    input logic             clk,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_ready,
    input logic             watch_request
);

  localparam int COUNT_W = 8;
  localparam int HEAD_DEPTH = 4;
  localparam int ADDRESS_W = $clog2(DEPTH);
  localparam int MACRO_ADDRESS_W = 6;
  localparam int LAST_BIT = 3;  // entry label: bit 3 ends the pixel, bits 2 to 0 its channels

  // RESET
  logic rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  logic running_reg = 1'b0;

  always @(posedge clk) running_reg <= rst_n;

  // DESIGN UNDER PROOF
  logic             s_ready;
  logic             m_valid;
  logic [WIDTH-1:0] m_data;
  logic             empty;

  atw_ldc_cache_queue #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .empty  (empty)
  );

  // ENVIRONMENT
  // The sender may drop or change an entry before it is taken, as the tag
  // stage does under flush, so only reset is assumed.
  always_comb begin
    if (!rst_n) begin
      assume (!s_valid);
    end
  end

  // ORDER
  // One entry, chosen freely, must leave after exactly the entries that were
  // ahead of it, unchanged and only once.
  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] in_flight_reg;
  logic               watch_active_reg;
  logic [COUNT_W-1:0] watch_ahead_reg;
  logic [  WIDTH-1:0] watch_data_reg;

  assign push = rst_n && s_valid && s_ready;
  assign pop  = rst_n && m_valid && m_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg    <= '0;
      watch_active_reg <= 1'b0;
    end else begin
      in_flight_reg <= in_flight_reg + COUNT_W'(push) - COUNT_W'(pop);
      if (watch_active_reg && pop) begin
        watch_ahead_reg <= watch_ahead_reg - 1'b1;
        if (watch_ahead_reg == 0) begin
          watch_active_reg <= 1'b0;
        end
      end
      if (!watch_active_reg && watch_request && push) begin
        watch_active_reg <= 1'b1;
        watch_data_reg   <= s_data;
        watch_ahead_reg  <= in_flight_reg - COUNT_W'(pop);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (in_flight_reg <= DEPTH + HEAD_DEPTH);
      assert (dut.level_reg <= DEPTH);
      assert (!(push && dut.level_reg == DEPTH));
      assert (empty == (in_flight_reg == 0));
      if (dut.read_stage2_reg) begin
        assert (dut.u_head.s_ready);
      end
      if (pop) begin
        assert (in_flight_reg != 0);
        if (watch_active_reg && watch_ahead_reg == 0) begin
          assert (m_data == watch_data_reg);
        end
      end
    end
  end

  // INDUCTION INVARIANTS
  // From the oldest, the entries in flight are in the head buffer, in the two
  // read stages and in the RAM. The watched one is found by its place in that
  // order.
  logic [        COUNT_W-1:0] head_level;
  logic [        COUNT_W-1:0] stage_count;
  logic [        COUNT_W-1:0] ram_offset;
  logic [               63:0] watch_expected;
  logic [      ADDRESS_W-1:0] watch_address;
  logic [MACRO_ADDRESS_W-1:0] watch_row;

  always_comb begin
    head_level = COUNT_W'(dut.u_head.level_reg);
    stage_count = COUNT_W'(dut.read_stage1_reg) + COUNT_W'(dut.read_stage2_reg);
    ram_offset = watch_ahead_reg - head_level - stage_count;
    watch_address = dut.read_address_reg + ADDRESS_W'(ram_offset);
    watch_row = MACRO_ADDRESS_W'(watch_address);
    watch_expected = {{(64 - WIDTH) {1'b0}}, watch_data_reg};
  end

  always_comb begin
    if (rst_n) begin
      assert (in_flight_reg == head_level + stage_count + COUNT_W'(dut.level_reg));
      assert (dut.write_address_reg - dut.read_address_reg == ADDRESS_W'(dut.level_reg));
      assert (dut.ready_reg == (running_reg && dut.level_reg != DEPTH));
      assert (COUNT_W'(dut.credit_reg) + head_level + stage_count == HEAD_DEPTH);
      assert (dut.u_head.level_reg <= HEAD_DEPTH);
      assert (dut.u_head.m_valid_reg == (dut.u_head.level_reg != 0));
      assert (dut.u_head.read_pointer_reg + 2'(dut.u_head.level_reg)
          == dut.u_head.write_pointer_reg);
      assert (dut.u_ram.read_pending_reg == dut.read_stage1_reg || !running_reg);
      assert (running_reg || in_flight_reg == 0);
      if (watch_active_reg) begin
        assert (watch_ahead_reg < in_flight_reg);
        if (watch_ahead_reg < head_level) begin
          assert (dut.u_head.storage[dut.u_head.read_pointer_reg + 2'(watch_ahead_reg)]
              == watch_data_reg);
        end else if (dut.read_stage2_reg && watch_ahead_reg == head_level) begin
          assert (dut.u_ram.read_data_reg == watch_expected);
        end else if (dut.read_stage1_reg
            && watch_ahead_reg == head_level + COUNT_W'(dut.read_stage2_reg)) begin
          assert (dut.u_ram.bank_read_data == watch_expected);
        end else begin
          assert (dut.u_ram.gen_shallow.gen_bank[0].gen_column[0].u_macro.memory[watch_row]
              == watch_expected);
        end
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (dut.level_reg == DEPTH);
      cover (in_flight_reg == DEPTH + HEAD_DEPTH);
      cover (pop && watch_active_reg && watch_ahead_reg == 0 && in_flight_reg > DEPTH + 2);
      cover (pop && watch_active_reg && watch_ahead_reg == 0 && !watch_data_reg[LAST_BIT]
          && in_flight_reg > 1);
    end
  end

endmodule
