// Asynchronous FIFO with Gray-coded pointers, flop storage and registered full and empty.
module atw_ldc_async_fifo #(
    parameter WIDTH       = 26,
    parameter DEPTH       = 64,  // a power of two, at least 4
    parameter SYNC_STAGES = 2
) (
    input  wire             write_clk,
    input  wire             write_rst_n,
    input  wire             write_clear,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    input  wire             read_clk,
    input  wire             read_rst_n,
    input  wire             read_clear,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  localparam ADDRESS_W = $clog2(DEPTH);
  localparam POINTER_W = ADDRESS_W + 1;

  // DEPTH CHECK
  generate
    if (DEPTH < 4 || (1 << ADDRESS_W) != DEPTH) begin : gen_bad_depth
      atw_ldc_async_fifo_unsupported_depth u_unsupported ();
    end
  endgenerate

  // STORAGE
  reg [WIDTH-1:0] storage[0:DEPTH-1];

  // POINTERS
  reg [POINTER_W-1:0] write_binary_reg;
  reg [POINTER_W-1:0] write_gray_reg;
  reg full_reg;
  wire [POINTER_W-1:0] read_gray_sync;
  reg [POINTER_W-1:0] read_binary_reg;
  reg [POINTER_W-1:0] read_gray_reg;
  reg empty_reg;
  wire [POINTER_W-1:0] write_gray_sync;

  // WRITE DOMAIN
  wire push = s_valid && s_ready;
  wire [POINTER_W-1:0] write_binary_next = write_binary_reg + {{ADDRESS_W{1'b0}}, push};
  wire [POINTER_W-1:0] write_gray_next = write_binary_next ^ (write_binary_next >> 1);

  // Full when the write pointer is one lap ahead, which in Gray code is the
  // read pointer with its top two bits inverted.
  wire [POINTER_W-1:0] full_gray = {
    ~read_gray_sync[POINTER_W-1:POINTER_W-2], read_gray_sync[POINTER_W-3:0]
  };

  // An end in reset stops but keeps its pointer, because a jump to zero is not a Gray step and
  // the other end could sample a mix of old and new bits. The pointer clears under write_clear,
  // which comes only while the other end's synchronizers are held in reset.
  always @(posedge write_clk) begin
    if (!write_rst_n) begin
      full_reg <= 1'b1;
      if (write_clear) begin
        write_binary_reg <= {POINTER_W{1'b0}};
        write_gray_reg   <= {POINTER_W{1'b0}};
      end
    end else begin
      write_binary_reg <= write_binary_next;
      write_gray_reg   <= write_gray_next;
      full_reg         <= (write_gray_next == full_gray);
    end
  end

  always @(posedge write_clk) begin
    if (push) begin
      storage[write_binary_reg[ADDRESS_W-1:0]] <= s_data;
    end
  end

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < POINTER_W; bit_index = bit_index + 1) begin : gen_read_sync
      atw_sync #(
          .STAGES(SYNC_STAGES)
      ) u_read_gray_sync (
          .clk     (write_clk),
          .rst_n   (write_rst_n),
          .data_in (read_gray_reg[bit_index]),
          .data_out(read_gray_sync[bit_index])
      );
    end
  endgenerate

  // READ DOMAIN
  wire                 pop = m_valid && m_ready;
  wire [POINTER_W-1:0] read_binary_next = read_binary_reg + {{ADDRESS_W{1'b0}}, pop};
  wire [POINTER_W-1:0] read_gray_next = read_binary_next ^ (read_binary_next >> 1);

  always @(posedge read_clk) begin
    if (!read_rst_n) begin
      empty_reg <= 1'b1;
      if (read_clear) begin
        read_binary_reg <= {POINTER_W{1'b0}};
        read_gray_reg   <= {POINTER_W{1'b0}};
      end
    end else begin
      read_binary_reg <= read_binary_next;
      read_gray_reg   <= read_gray_next;
      empty_reg       <= (read_gray_next == write_gray_sync);
    end
  end

  generate
    for (bit_index = 0; bit_index < POINTER_W; bit_index = bit_index + 1) begin : gen_write_sync
      atw_sync #(
          .STAGES(SYNC_STAGES)
      ) u_write_gray_sync (
          .clk     (read_clk),
          .rst_n   (read_rst_n),
          .data_in (write_gray_reg[bit_index]),
          .data_out(write_gray_sync[bit_index])
      );
    end
  endgenerate

  // OUTPUTS
  // Both handshakes are gated by the reset itself, so neither end takes a
  // transfer at its first edge in reset, before full and empty are set.
  assign s_ready = write_rst_n && !full_reg;
  assign m_valid = read_rst_n && !empty_reg;
  assign m_data  = storage[read_binary_reg[ADDRESS_W-1:0]];

endmodule
