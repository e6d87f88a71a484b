// Flop-based synchronous FIFO with registered full and empty flags.
module atw_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input                        clk,
    input                        rst_n,
    input                        s_valid,
    output                       s_ready,
    input  [          WIDTH-1:0] s_data,
    output                       m_valid,
    input                        m_ready,
    output [          WIDTH-1:0] m_data,
    output [$clog2(DEPTH+1)-1:0] level
);

  localparam integer POINTER_WIDTH = $clog2(DEPTH);
  localparam integer LEVEL_WIDTH = $clog2(DEPTH + 1);
  localparam [31:0] LAST_ENTRY_VALUE = DEPTH - 1;
  localparam [31:0] FULL_LEVEL_VALUE = DEPTH;
  localparam [POINTER_WIDTH-1:0] LAST_ENTRY = LAST_ENTRY_VALUE[POINTER_WIDTH-1:0];
  localparam [LEVEL_WIDTH-1:0] FULL_LEVEL = FULL_LEVEL_VALUE[LEVEL_WIDTH-1:0];
  localparam [LEVEL_WIDTH-1:0] ALMOST_FULL_LEVEL = LAST_ENTRY_VALUE[LEVEL_WIDTH-1:0];
  localparam [LEVEL_WIDTH-1:0] ONE_ENTRY = 1;

  // DEPTH CHECK
  // A depth below two instantiates a module that does not exist, so that
  // elaboration stops.
  generate
    if (DEPTH < 2) begin : gen_bad_depth
      atw_fifo_unsupported_depth u_unsupported ();
    end
  endgenerate

  // STORAGE
  reg [WIDTH-1:0] storage[0:DEPTH-1];

  // CONTROL STATE
  reg [POINTER_WIDTH-1:0] write_pointer_reg;
  reg [POINTER_WIDTH-1:0] write_pointer_next;
  reg [POINTER_WIDTH-1:0] read_pointer_reg;
  reg [POINTER_WIDTH-1:0] read_pointer_next;
  reg [LEVEL_WIDTH-1:0] level_reg;
  reg [LEVEL_WIDTH-1:0] level_next;
  reg s_ready_reg;
  reg s_ready_next;
  reg m_valid_reg;
  reg m_valid_next;

  wire push = s_valid && s_ready_reg;
  wire pop = m_valid_reg && m_ready;

  // NEXT STATE
  always @(*) begin
    write_pointer_next = write_pointer_reg;
    read_pointer_next  = read_pointer_reg;
    level_next         = level_reg;
    s_ready_next       = (level_reg != FULL_LEVEL);
    m_valid_next       = (level_reg != {LEVEL_WIDTH{1'b0}});

    if (push) begin
      if (write_pointer_reg == LAST_ENTRY) begin
        write_pointer_next = {POINTER_WIDTH{1'b0}};
      end else begin
        write_pointer_next = write_pointer_reg + 1'b1;
      end
    end

    if (pop) begin
      if (read_pointer_reg == LAST_ENTRY) begin
        read_pointer_next = {POINTER_WIDTH{1'b0}};
      end else begin
        read_pointer_next = read_pointer_reg + 1'b1;
      end
    end

    if (push && !pop) begin
      level_next   = level_reg + 1'b1;
      m_valid_next = 1'b1;
      s_ready_next = (level_reg != ALMOST_FULL_LEVEL);
    end else if (pop && !push) begin
      level_next   = level_reg - 1'b1;
      s_ready_next = 1'b1;
      m_valid_next = (level_reg != ONE_ENTRY);
    end
  end

  // REGISTERS
  // s_ready is held low in reset and rises one cycle after it, so no transfer
  // is taken while the sender may still be in reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg <= {POINTER_WIDTH{1'b0}};
      read_pointer_reg  <= {POINTER_WIDTH{1'b0}};
      level_reg         <= {LEVEL_WIDTH{1'b0}};
      s_ready_reg       <= 1'b0;
      m_valid_reg       <= 1'b0;
    end else begin
      write_pointer_reg <= write_pointer_next;
      read_pointer_reg  <= read_pointer_next;
      level_reg         <= level_next;
      s_ready_reg       <= s_ready_next;
      m_valid_reg       <= m_valid_next;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      storage[write_pointer_reg] <= s_data;
    end
  end

  // READ MUX
  // Written as a compare per entry so that pointer values past the last entry
  // give zero rather than an undefined read when DEPTH is not a power of two.
  reg [WIDTH-1:0] read_data;
  integer entry;

  always @(*) begin
    read_data = {WIDTH{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (read_pointer_reg == entry[POINTER_WIDTH-1:0]) begin
        read_data = storage[entry];
      end
    end
  end

  // OUTPUTS
  assign s_ready = s_ready_reg;
  assign m_valid = m_valid_reg;
  assign m_data  = read_data;
  assign level   = level_reg;

endmodule
