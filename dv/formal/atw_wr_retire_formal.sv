// Formal harness for in-order band retirement in atw_wr_retire.
`include "atw_defines.vh"

module atw_wr_retire_formal #(
    parameter int AXI_ADDR_WIDTH = 8
) (
    input logic clk,

    // Tile generator
    input logic                   tile_load,
    input logic [`ATW_BAND_W-1:0] tile_band,
    input logic                   tile_poison,
    input logic                   tile_last_of_band,
    input logic                   emit,
    input logic                   emit_row_last,

    // AW and B channels
    input logic                      aw_fire,
    input logic                      aw_valid_next,
    input logic [AXI_ADDR_WIDTH-1:0] aw_addr,
    input logic                      m_axi_bvalid,
    input logic [               1:0] m_axi_bresp
);

  localparam int BAND_W = `ATW_BAND_W;
  localparam int SLOT_W = 2;
  localparam int MAX_WRITE_BURSTS = 16;
  localparam int BURST_POINTER_W = 4;
  localparam int BURST_COUNT_W = BURST_POINTER_W + 1;
  localparam int BAND_TABLE = 8;
  localparam int BAND_POINTER_W = 3;
  localparam int BAND_COUNT_W = BAND_POINTER_W + 1;
  localparam int RETIRE_WAIT_LIMIT = 2;

  // RESET
  // The first cycle is a reset cycle and reset stays released afterwards.
  logic rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  logic running_reg = 1'b0;

  always @(posedge clk) running_reg <= rst_n;

  // DESIGN UNDER PROOF
  logic                      band_ready;
  logic [        SLOT_W-1:0] tile_slot;
  logic                      burst_credit;
  logic                      emit_band_end;
  logic [        SLOT_W-1:0] emit_slot;
  logic [        SLOT_W-1:0] aw_slot;
  logic [        BAND_W-1:0] aw_band;
  logic                      m_axi_bready;
  logic                      m_retire_valid;
  logic [        BAND_W-1:0] m_retire_band;
  logic                      m_retire_read_error;
  logic                      m_retire_write_error;
  logic                      writes_idle;
  logic                      ev_write_error;
  logic [AXI_ADDR_WIDTH-1:0] ev_write_error_addr;
  logic [        BAND_W-1:0] ev_write_error_band;

  atw_wr_retire #(
      .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tile_load           (tile_load),
      .tile_band           (tile_band),
      .tile_poison         (tile_poison),
      .tile_last_of_band   (tile_last_of_band),
      .band_ready          (band_ready),
      .tile_slot           (tile_slot),
      .emit                (emit),
      .emit_band_end       (emit_band_end),
      .emit_slot           (emit_slot),
      .burst_credit        (burst_credit),
      .aw_fire             (aw_fire),
      .aw_valid_next       (aw_valid_next),
      .aw_slot             (aw_slot),
      .aw_band             (aw_band),
      .aw_addr             (aw_addr),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .m_retire_valid      (m_retire_valid),
      .m_retire_band       (m_retire_band),
      .m_retire_read_error (m_retire_read_error),
      .m_retire_write_error(m_retire_write_error),
      .writes_idle         (writes_idle),
      .ev_write_error      (ev_write_error),
      .ev_write_error_addr (ev_write_error_addr),
      .ev_write_error_band (ev_write_error_band)
  );

  // GENERATOR MODEL
  // One tile at a time, at least one row burst per tile, the last burst of a
  // band's last tile ending the band.
  logic                      gen_busy_reg;
  logic [        SLOT_W-1:0] gen_slot_reg;
  logic                      gen_last_of_band_reg;
  logic [BAND_POINTER_W-1:0] gen_index_reg;
  logic                      b_fire;

  assign emit_slot     = gen_slot_reg;
  assign emit_band_end = emit && emit_row_last && gen_last_of_band_reg;
  assign b_fire        = m_axi_bvalid && m_axi_bready;

  // BAND MODEL
  // Bands in the order their first tiles were loaded, each with the OR of
  // its tiles' poison and of its bursts' write errors.
  logic [        BAND_W-1:0] band_number        [BAND_TABLE];
  logic                      band_read_error    [BAND_TABLE];
  logic                      band_write_error   [BAND_TABLE];
  logic                      band_issued        [BAND_TABLE];
  logic [ BURST_COUNT_W-1:0] band_bursts        [BAND_TABLE];  // generated without a response
  logic [BAND_POINTER_W-1:0] band_head_reg;
  logic [BAND_POINTER_W-1:0] band_tail_reg;
  logic [  BAND_COUNT_W-1:0] band_count_reg;
  logic                      model_new_band_reg;
  logic [BAND_POINTER_W-1:0] load_index;

  assign load_index = model_new_band_reg ? band_tail_reg : gen_index_reg;

  // BURST MODEL
  // Bursts in generation order. AW takes them in that order and, with one
  // write ID, B answers them in that order too.
  logic [SLOT_W-1:0] burst_slot[2**BURST_POINTER_W];
  logic [BAND_POINTER_W-1:0] burst_index[2**BURST_POINTER_W];
  logic [BAND_W-1:0] burst_band[2**BURST_POINTER_W];
  logic [BURST_POINTER_W-1:0] burst_tail_reg;  // next to generate
  logic [BURST_POINTER_W-1:0] burst_aw_reg;  // next to take AW
  logic [BURST_POINTER_W-1:0] burst_head_reg;  // next to take B
  logic [BURST_COUNT_W-1:0] generated_count_reg;  // generated without a response
  logic [BURST_COUNT_W-1:0] waiting_aw_count_reg;  // generated without AW
  logic [BURST_COUNT_W-1:0] accepted_count_reg;  // AW taken without a response
  logic [BAND_POINTER_W-1:0] b_index;

  assign aw_slot = burst_slot[burst_aw_reg];
  assign aw_band = burst_band[burst_aw_reg];
  assign b_index = burst_index[burst_head_reg];

  // ENVIRONMENT
  always_comb begin
    if (!rst_n) begin
      assume (!tile_load && !emit && !aw_fire && !m_axi_bvalid);
    end
    if (tile_load) begin
      assume (band_ready && !gen_busy_reg);
    end
    if (emit) begin
      assume (gen_busy_reg && burst_credit);
    end
    if (aw_fire) begin
      assume (waiting_aw_count_reg != 0);
    end
    if (m_axi_bvalid) begin
      assume (accepted_count_reg != 0);
    end
  end

  logic       b_hold_reg;
  logic [1:0] b_resp_reg;

  always_ff @(posedge clk) begin
    b_hold_reg <= rst_n && m_axi_bvalid && !m_axi_bready;
    b_resp_reg <= m_axi_bresp;
  end

  always_comb begin
    if (b_hold_reg) begin
      assume (m_axi_bvalid && (m_axi_bresp == b_resp_reg));
    end
  end

  // MODEL UPDATE
  logic aw_take;
  logic b_take;

  assign aw_take = aw_fire && rst_n;
  assign b_take  = b_fire && rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_busy_reg         <= 1'b0;
      gen_index_reg        <= '1;
      model_new_band_reg   <= 1'b1;
      band_head_reg        <= '0;
      band_tail_reg        <= '0;
      band_count_reg       <= '0;
      burst_tail_reg       <= '0;
      burst_aw_reg         <= '0;
      burst_head_reg       <= '0;
      generated_count_reg  <= '0;
      waiting_aw_count_reg <= '0;
      accepted_count_reg   <= '0;
      for (int index = 0; index < BAND_TABLE; index++) begin
        band_issued[index] <= 1'b0;
        band_bursts[index] <= '0;
      end
    end else begin
      // Tiles
      if (tile_load) begin
        gen_busy_reg         <= 1'b1;
        gen_slot_reg         <= tile_slot;
        gen_last_of_band_reg <= tile_last_of_band;
        gen_index_reg        <= load_index;
        model_new_band_reg   <= tile_last_of_band;
        if (model_new_band_reg) begin
          band_number[band_tail_reg]      <= tile_band;
          band_read_error[band_tail_reg]  <= tile_poison;
          band_write_error[band_tail_reg] <= 1'b0;
          band_issued[band_tail_reg]      <= 1'b0;
          band_tail_reg                   <= band_tail_reg + 1'b1;
        end else if (tile_poison) begin
          band_read_error[gen_index_reg] <= 1'b1;
        end
      end else if (emit && emit_row_last) begin
        gen_busy_reg <= 1'b0;
      end

      // Bursts
      if (emit) begin
        burst_slot[burst_tail_reg]  <= gen_slot_reg;
        burst_index[burst_tail_reg] <= gen_index_reg;
        burst_band[burst_tail_reg]  <= band_number[gen_index_reg];
        burst_tail_reg              <= burst_tail_reg + 1'b1;
        if (emit_band_end) begin
          band_issued[gen_index_reg] <= 1'b1;
        end
      end
      if (aw_take) begin
        burst_aw_reg <= burst_aw_reg + 1'b1;
      end
      if (b_take) begin
        burst_head_reg <= burst_head_reg + 1'b1;
        if (m_axi_bresp[1]) begin
          band_write_error[b_index] <= 1'b1;
        end
      end
      for (int index = 0; index < BAND_TABLE; index++) begin
        band_bursts[index] <= band_bursts[index]
            + BURST_COUNT_W'(emit && (gen_index_reg == BAND_POINTER_W'(index)))
            - BURST_COUNT_W'(b_take && (b_index == BAND_POINTER_W'(index)));
      end
      generated_count_reg <= generated_count_reg + BURST_COUNT_W'(emit) - BURST_COUNT_W'(b_take);
      waiting_aw_count_reg <= waiting_aw_count_reg + BURST_COUNT_W'(emit) - BURST_COUNT_W'(aw_take);
      accepted_count_reg <= accepted_count_reg + BURST_COUNT_W'(aw_take) - BURST_COUNT_W'(b_take);

      // Retirement
      band_count_reg <= band_count_reg + BAND_COUNT_W'(tile_load && model_new_band_reg)
          - BAND_COUNT_W'(m_retire_valid);
      if (m_retire_valid) begin
        band_head_reg <= band_head_reg + 1'b1;
      end
    end
  end

  // RETIREMENT
  logic head_done;
  logic [1:0] retire_wait_reg;

  assign head_done = (band_count_reg != 0) && band_issued[band_head_reg]
      && (band_bursts[band_head_reg] == 0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_wait_reg <= '0;
    end else if (head_done && !m_retire_valid) begin
      retire_wait_reg <= retire_wait_reg + 1'b1;
    end else begin
      retire_wait_reg <= '0;
    end
  end

  always_comb begin
    if (rst_n && m_retire_valid) begin
      assert (band_count_reg != 0);
      assert (m_retire_band == band_number[band_head_reg]);
      assert (band_issued[band_head_reg]);
      assert (band_bursts[band_head_reg] == 0);
      assert (m_retire_read_error == band_read_error[band_head_reg]);
      assert (m_retire_write_error == band_write_error[band_head_reg]);
    end
    if (rst_n) begin
      assert (retire_wait_reg <= RETIRE_WAIT_LIMIT);
    end
  end

  // OUTSTANDING COUNTS
  always_comb begin
    if (rst_n) begin
      assert (dut.generated_reg <= MAX_WRITE_BURSTS);
      assert (dut.generated_reg == generated_count_reg);
      assert (dut.accepted_reg == accepted_count_reg);
      assert (band_count_reg <= 5);
      for (int slot = 0; slot < 4; slot++) begin
        assert (dut.slot_pending_reg[slot] <= MAX_WRITE_BURSTS);
      end
    end
    if (rst_n && b_fire) begin
      assert (dut.generated_reg != 0);
      assert (dut.accepted_reg != 0);
      assert (dut.slot_pending_reg[dut.b_slot] != 0);
      assert (dut.b_slot == burst_slot[burst_head_reg]);
    end
  end

  // INDUCTION INVARIANTS
  // Allocation k of the model goes to table entry k mod 8 and to band slot
  // k mod 4, so the two tables line up on the low index bits. The band that
  // m_retire_valid reports has already left the slot table, and a finished
  // head band is retired in the next cycle.
  logic [BAND_POINTER_W-1:0] band_offset[BAND_TABLE];
  logic band_live[BAND_TABLE];
  logic band_held[BAND_TABLE];  // live and not yet out of the slot table
  logic [7:0] burst_before[BAND_TABLE];  // bursts of earlier bands, by offset from the head
  logic [7:0] burst_through[BAND_TABLE];
  logic [BURST_POINTER_W-1:0] burst_pointer;
  logic [BAND_POINTER_W-1:0] burst_offset;

  always_comb begin
    for (int index = 0; index < BAND_TABLE; index++) begin
      band_offset[index] = BAND_POINTER_W'(index) - band_head_reg;
      band_live[index]   = BAND_COUNT_W'(band_offset[index]) < band_count_reg;
      band_held[index]   = band_live[index] && !(m_retire_valid && band_offset[index] == 0);
    end
    for (int offset = 0; offset < BAND_TABLE; offset++) begin
      burst_before[offset] = (offset == 0) ? 8'd0 : burst_through[offset-1];
      burst_through[offset] = burst_before[offset]
          + 8'(band_bursts[band_head_reg+BAND_POINTER_W'(offset)]);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (BAND_POINTER_W'(band_count_reg) == BAND_POINTER_W'(band_tail_reg - band_head_reg));
      assert (gen_index_reg == band_tail_reg - 1'b1);
      assert (dut.tail_reg == band_tail_reg[SLOT_W-1:0]);
      assert (dut.head_reg == band_head_reg[SLOT_W-1:0] + SLOT_W'(m_retire_valid));
      assert (dut.slots_used_reg == band_count_reg - BAND_COUNT_W'(m_retire_valid));
      assert (dut.slots_used_reg <= 4);
      assert (dut.new_band_reg == model_new_band_reg);
      assert (model_new_band_reg || (band_count_reg != 0 && dut.band_slot_reg == gen_index_reg[SLOT_W-1:0]));
      assert (!m_retire_valid || band_count_reg != 0);
      assert (retire_wait_reg <= 1);
      assert (retire_wait_reg == 0 || m_retire_valid);
      assert (!head_done || m_retire_valid || dut.retire);
      if (gen_busy_reg) begin
        assert (gen_slot_reg == gen_index_reg[SLOT_W-1:0]);
        assert (gen_last_of_band_reg == model_new_band_reg);
        assert (band_count_reg != 0);
      end
      assert (BURST_POINTER_W'(generated_count_reg) == burst_tail_reg - burst_head_reg);
      assert (BURST_POINTER_W'(accepted_count_reg) == burst_aw_reg - burst_head_reg);
      assert (generated_count_reg == waiting_aw_count_reg + accepted_count_reg);
      assert (accepted_count_reg <= generated_count_reg);
      assert (generated_count_reg <= MAX_WRITE_BURSTS);
      assert (burst_through[BAND_TABLE-1] == 8'(generated_count_reg));
      assert (dut.u_response_queue.level_reg == accepted_count_reg);
      assert (dut.u_response_queue.m_valid_reg == (accepted_count_reg != 0));
      assert (dut.u_response_queue.read_pointer_reg == burst_head_reg);
      assert (dut.u_response_queue.write_pointer_reg == burst_aw_reg);
      for (int index = 0; index < BAND_TABLE; index++) begin
        if (!band_live[index]) begin
          assert (band_bursts[index] == 0);
        end
        if (band_live[index]) begin
          assert (band_issued[index] == !(BAND_POINTER_W'(index) == gen_index_reg
              && (!model_new_band_reg || gen_busy_reg)));
        end
        if (band_held[index]) begin
          assert (dut.slot_valid_reg[index%4]);
          assert (dut.slot_band_reg[index%4] == band_number[index]);
          assert (dut.slot_read_error_reg[index%4] == band_read_error[index]);
          assert (dut.slot_write_error_reg[index%4] == band_write_error[index]);
          assert (dut.slot_pending_reg[index%4] == band_bursts[index]);
          assert (dut.slot_issued_reg[index%4] == band_issued[index]);
        end
      end
      for (int slot = 0; slot < 4; slot++) begin
        if (!band_held[slot] && !band_held[slot+4]) begin
          assert (!dut.slot_valid_reg[slot]);
          assert (dut.slot_pending_reg[slot] == 0);
        end
      end
      for (int position = 0; position < 2 ** BURST_POINTER_W; position++) begin
        burst_pointer = burst_head_reg + BURST_POINTER_W'(position);
        burst_offset  = burst_index[burst_pointer] - band_head_reg;
        if (BURST_COUNT_W'(position) < generated_count_reg) begin
          assert (band_live[burst_index[burst_pointer]]);
          assert (8'(position) >= burst_before[burst_offset]);
          assert (8'(position) < burst_through[burst_offset]);
          assert (burst_slot[burst_pointer] == burst_index[burst_pointer][SLOT_W-1:0]);
          assert (burst_band[burst_pointer] == band_number[burst_index[burst_pointer]]);
        end
        if (BURST_COUNT_W'(position) < accepted_count_reg) begin
          assert (dut.u_response_queue.storage[dut.u_response_queue.read_pointer_reg
              + BURST_POINTER_W'(position)][AXI_ADDR_WIDTH+BAND_W+:SLOT_W]
              == burst_slot[burst_pointer]);
        end
      end
    end
    if (rst_n) begin
      assert (m_axi_bready == running_reg);
      assert (dut.u_response_queue.s_ready_reg
          == (running_reg && accepted_count_reg != MAX_WRITE_BURSTS));
      assert (running_reg || (generated_count_reg == 0 && band_count_reg == 0));
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (m_retire_valid && m_retire_write_error && !m_retire_read_error);
      cover (m_retire_valid && band_head_reg == 3'd1);
    end
  end

endmodule
