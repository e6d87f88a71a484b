// Band table, write responses and in-order band retirement.
`include "atw_defines.vh"

module atw_wr_retire #(
    parameter AXI_ADDR_WIDTH = 40
) (
    input wire clk,
    input wire rst_n,

    // Tiles entering the burst generator
    input  wire                   tile_load,
    input  wire [`ATW_BAND_W-1:0] tile_band,
    input  wire                   tile_poison,
    input  wire                   tile_last_of_band,
    output wire                   band_ready,
    output wire [            1:0] tile_slot,

    // Generated and accepted bursts
    input  wire                      emit,
    input  wire                      emit_band_end,
    input  wire [               1:0] emit_slot,
    output wire                      burst_credit,
    input  wire                      aw_fire,
    input  wire                      aw_valid_next,
    input  wire [               1:0] aw_slot,
    input  wire [   `ATW_BAND_W-1:0] aw_band,
    input  wire [AXI_ADDR_WIDTH-1:0] aw_addr,

    // Write responses
    // Bit 0 of BRESP only tells SLVERR from DECERR.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire       m_axi_bvalid,
    output wire       m_axi_bready,

    // Band retirement
    output wire                   m_retire_valid,
    output wire [`ATW_BAND_W-1:0] m_retire_band,
    output wire                   m_retire_read_error,
    output wire                   m_retire_write_error,

    // Status and events
    output wire                      writes_idle,
    output wire                      ev_write_error,
    output wire [AXI_ADDR_WIDTH-1:0] ev_write_error_addr,
    output wire [   `ATW_BAND_W-1:0] ev_write_error_band
);

  // WIDTHS AND LIMITS
  localparam ADDR_W = AXI_ADDR_WIDTH;
  localparam BAND_W = `ATW_BAND_W;
  localparam MAX_WRITE_BURSTS = 16;
  localparam SLOTS = 4;
  localparam SLOT_W = 2;
  localparam OUTSTANDING_W = 5;
  localparam B_ENTRY_W = SLOT_W + BAND_W + ADDR_W;
  localparam [OUTSTANDING_W-1:0] OUTSTANDING_LIMIT = MAX_WRITE_BURSTS;

  // QUEUE STATUS
  // Ready flags and levels that only the bound checker reads.
  /* verilator lint_off UNUSEDSIGNAL */
  wire b_queue_ready;
  wire b_queue_valid;
  wire [$clog2(MAX_WRITE_BURSTS+1)-1:0] b_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // BAND TABLE
  reg slot_valid_reg[0:SLOTS-1];
  reg [BAND_W-1:0] slot_band_reg[0:SLOTS-1];
  reg slot_read_error_reg[0:SLOTS-1];
  reg slot_write_error_reg[0:SLOTS-1];
  reg slot_issued_reg[0:SLOTS-1];  // last burst of the band generated
  reg [OUTSTANDING_W-1:0] slot_pending_reg[0:SLOTS-1];  // bursts without a response
  reg [SLOT_W-1:0] head_reg;
  reg [SLOT_W-1:0] tail_reg;
  reg [SLOT_W:0] slots_used_reg;
  reg [SLOT_W-1:0] band_slot_reg;
  reg new_band_reg;
  reg [OUTSTANDING_W-1:0] generated_reg;  // bursts generated without a response

  wire slot_free = !slots_used_reg[SLOT_W];
  wire allocate = tile_load && new_band_reg;

  // WRITE RESPONSES
  wire b_fire;
  wire [B_ENTRY_W-1:0] b_entry;
  reg bready_reg;

  assign b_fire = m_axi_bvalid && bready_reg;

  atw_fifo #(
      .WIDTH(B_ENTRY_W),
      .DEPTH(MAX_WRITE_BURSTS)
  ) u_response_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_fire),
      .s_ready(b_queue_ready),
      .s_data ({aw_slot, aw_band, aw_addr}),
      .m_valid(b_queue_valid),
      .m_ready(b_fire),
      .m_data (b_entry),
      .level  (b_level)
  );

  wire [SLOT_W-1:0] b_slot = b_entry[ADDR_W+BAND_W+:SLOT_W];
  wire              b_error = m_axi_bresp[1];

  reg               ev_write_error_reg;
  reg  [ADDR_W-1:0] ev_write_error_addr_reg;
  reg  [BAND_W-1:0] ev_write_error_band_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bready_reg         <= 1'b0;
      ev_write_error_reg <= 1'b0;
    end else begin
      bready_reg         <= 1'b1;
      ev_write_error_reg <= b_fire && b_error;
    end
  end

  always @(posedge clk) begin
    if (b_fire) begin
      ev_write_error_addr_reg <= b_entry[ADDR_W-1:0];
      ev_write_error_band_reg <= b_entry[ADDR_W+:BAND_W];
    end
  end

  // OUTSTANDING COUNTS
  // generated_reg limits bursts from generation to response. accepted_reg
  // counts AWs accepted without a response, for the drain.
  reg [OUTSTANDING_W-1:0] accepted_reg;
  reg [OUTSTANDING_W-1:0] accepted_next;
  reg                     writes_idle_reg;

  always @(*) begin
    accepted_next = accepted_reg;
    if (aw_fire && !b_fire) begin
      accepted_next = accepted_reg + 1'b1;
    end else if (!aw_fire && b_fire) begin
      accepted_next = accepted_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      generated_reg   <= {OUTSTANDING_W{1'b0}};
      accepted_reg    <= {OUTSTANDING_W{1'b0}};
      writes_idle_reg <= 1'b1;
    end else begin
      if (emit && !b_fire) begin
        generated_reg <= generated_reg + 1'b1;
      end else if (!emit && b_fire) begin
        generated_reg <= generated_reg - 1'b1;
      end
      accepted_reg    <= accepted_next;
      writes_idle_reg <= !aw_valid_next && (accepted_next == {OUTSTANDING_W{1'b0}});
    end
  end

  // BAND TABLE UPDATE
  // A band retires from the head once its last burst has been generated and
  // no burst of it waits for a response.
  reg retire_valid_reg;
  reg [BAND_W-1:0] retire_band_reg;
  reg retire_read_error_reg;
  reg retire_write_error_reg;

  wire retire = slot_valid_reg[head_reg] && slot_issued_reg[head_reg]
      && (slot_pending_reg[head_reg] == {OUTSTANDING_W{1'b0}});
  wire [SLOT_W-1:0] load_slot = new_band_reg ? tail_reg : band_slot_reg;
  integer slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg       <= {SLOT_W{1'b0}};
      tail_reg       <= {SLOT_W{1'b0}};
      slots_used_reg <= {(SLOT_W + 1) {1'b0}};
      band_slot_reg  <= {SLOT_W{1'b0}};
      new_band_reg   <= 1'b1;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        slot_valid_reg[slot]   <= 1'b0;
        slot_issued_reg[slot]  <= 1'b0;
        slot_pending_reg[slot] <= {OUTSTANDING_W{1'b0}};
      end
    end else begin
      if (allocate) begin
        tail_reg      <= tail_reg + 1'b1;
        band_slot_reg <= tail_reg;
      end
      if (tile_load) begin
        new_band_reg <= tile_last_of_band;
      end
      if (retire) begin
        head_reg <= head_reg + 1'b1;
      end
      if (allocate && !retire) begin
        slots_used_reg <= slots_used_reg + 1'b1;
      end else if (!allocate && retire) begin
        slots_used_reg <= slots_used_reg - 1'b1;
      end

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (allocate && (tail_reg == slot[SLOT_W-1:0])) begin
          slot_valid_reg[slot] <= 1'b1;
        end else if (retire && (head_reg == slot[SLOT_W-1:0])) begin
          slot_valid_reg[slot] <= 1'b0;
        end

        if (allocate && (tail_reg == slot[SLOT_W-1:0])) begin
          slot_issued_reg[slot] <= 1'b0;
        end else if (emit_band_end && (emit_slot == slot[SLOT_W-1:0])) begin
          slot_issued_reg[slot] <= 1'b1;
        end

        if (emit && (emit_slot == slot[SLOT_W-1:0])
            && !(b_fire && (b_slot == slot[SLOT_W-1:0]))) begin
          slot_pending_reg[slot] <= slot_pending_reg[slot] + 1'b1;
        end else if (!(emit && (emit_slot == slot[SLOT_W-1:0]))
            && b_fire && (b_slot == slot[SLOT_W-1:0])) begin
          slot_pending_reg[slot] <= slot_pending_reg[slot] - 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (allocate && (tail_reg == slot[SLOT_W-1:0])) begin
        slot_band_reg[slot]        <= tile_band;
        slot_read_error_reg[slot]  <= tile_poison;
        slot_write_error_reg[slot] <= 1'b0;
      end else begin
        if (tile_load && (load_slot == slot[SLOT_W-1:0]) && tile_poison) begin
          slot_read_error_reg[slot] <= 1'b1;
        end
        if (b_fire && b_error && (b_slot == slot[SLOT_W-1:0])) begin
          slot_write_error_reg[slot] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      retire_valid_reg <= 1'b0;
    end else begin
      retire_valid_reg <= retire;
    end
  end

  always @(posedge clk) begin
    if (retire) begin
      retire_band_reg        <= slot_band_reg[head_reg];
      retire_read_error_reg  <= slot_read_error_reg[head_reg];
      retire_write_error_reg <= slot_write_error_reg[head_reg];
    end
  end


  // OUTPUTS
  assign band_ready           = !new_band_reg || slot_free;
  assign tile_slot            = load_slot;
  assign burst_credit         = generated_reg < OUTSTANDING_LIMIT;
  assign m_axi_bready         = bready_reg;

  assign m_retire_valid       = retire_valid_reg;
  assign m_retire_band        = retire_band_reg;
  assign m_retire_read_error  = retire_read_error_reg;
  assign m_retire_write_error = retire_write_error_reg;

  assign writes_idle          = writes_idle_reg;
  assign ev_write_error       = ev_write_error_reg;
  assign ev_write_error_addr  = ev_write_error_addr_reg;
  assign ev_write_error_band  = ev_write_error_band_reg;

endmodule
