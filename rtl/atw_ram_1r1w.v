// One-read one-write RAM built from ASAP7 fakeregfile macros with a registered read port.
module atw_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 64
) (
    input                      clk,
    input                      write_enable,
    input  [$clog2(DEPTH)-1:0] write_address,
    input  [        WIDTH-1:0] write_data,
    input                      read_enable,
    input  [$clog2(DEPTH)-1:0] read_address,
    output [        WIDTH-1:0] read_data
);

  localparam integer ADDRESS_WIDTH = $clog2(DEPTH);
  localparam integer MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
  localparam integer MACRO_ADDRESS_WIDTH = $clog2(MACRO_DEPTH);
  localparam integer MACRO_WIDTH = 64;
  localparam integer COLUMNS = WIDTH / MACRO_WIDTH;
  localparam integer BANKS = (DEPTH <= 64) ? 1 : DEPTH / MACRO_DEPTH;
  localparam integer BANK_WIDTH = (BANKS > 1) ? $clog2(BANKS) : 1;

  // GEOMETRY CHECK
  // An unsupported shape instantiates a module that does not exist, so that
  // elaboration stops instead of building a partial array.
  generate
    if ((WIDTH % MACRO_WIDTH != 0) || (DEPTH < 2)
        || ((DEPTH > 64) && (DEPTH % MACRO_DEPTH != 0)))
    begin : gen_bad_geometry
      atw_ram_1r1w_unsupported_geometry u_unsupported ();
    end
  endgenerate

  // ADDRESS SPLIT
  wire [BANK_WIDTH-1:0] write_bank;
  wire [BANK_WIDTH-1:0] read_bank;
  wire [MACRO_ADDRESS_WIDTH-1:0] macro_write_address;
  wire [MACRO_ADDRESS_WIDTH-1:0] macro_read_address;

  generate
    if (BANKS > 1) begin : gen_banked_address
      assign write_bank          = write_address[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];
      assign read_bank           = read_address[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];
      assign macro_write_address = write_address[MACRO_ADDRESS_WIDTH-1:0];
      assign macro_read_address  = read_address[MACRO_ADDRESS_WIDTH-1:0];
    end else if (ADDRESS_WIDTH < MACRO_ADDRESS_WIDTH) begin : gen_padded_address
      assign write_bank          = {BANK_WIDTH{1'b0}};
      assign read_bank           = {BANK_WIDTH{1'b0}};
      assign macro_write_address = {{(MACRO_ADDRESS_WIDTH - ADDRESS_WIDTH) {1'b0}}, write_address};
      assign macro_read_address  = {{(MACRO_ADDRESS_WIDTH - ADDRESS_WIDTH) {1'b0}}, read_address};
    end else begin : gen_direct_address
      assign write_bank          = {BANK_WIDTH{1'b0}};
      assign read_bank           = {BANK_WIDTH{1'b0}};
      assign macro_write_address = write_address;
      assign macro_read_address  = read_address;
    end
  endgenerate

  // MACRO ARRAY
  wire [BANKS*WIDTH-1:0] bank_read_data;

  genvar bank_index;
  genvar column_index;
  generate
    if (MACRO_DEPTH == 64) begin : gen_shallow
      for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : gen_bank
        for (
            column_index = 0; column_index < COLUMNS; column_index = column_index + 1
        ) begin : gen_column
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (read_enable && (read_bank == bank_index)),
              .wen_in   (write_enable && (write_bank == bank_index)),
              .raddr_in (macro_read_address),
              .waddr_in (macro_write_address),
              .wdata_in (write_data[column_index*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rdata_out(bank_read_data[bank_index*WIDTH+column_index*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end else begin : gen_deep
      for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : gen_bank
        for (
            column_index = 0; column_index < COLUMNS; column_index = column_index + 1
        ) begin : gen_column
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (read_enable && (read_bank == bank_index)),
              .wen_in   (write_enable && (write_bank == bank_index)),
              .raddr_in (macro_read_address),
              .waddr_in (macro_write_address),
              .wdata_in (write_data[column_index*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rdata_out(bank_read_data[bank_index*WIDTH+column_index*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  endgenerate

  // READ PIPELINE
  // The read flag has no reset because the wrapper has none. It is a plain
  // pipeline stage, defined one cycle after read_enable is driven.
  reg              read_pending_reg;
  reg  [WIDTH-1:0] read_data_reg;
  wire [WIDTH-1:0] selected_data;

  always @(posedge clk) begin
    read_pending_reg <= read_enable;

    if (read_pending_reg) begin
      read_data_reg <= selected_data;
    end
  end

  // BANK SELECT
  generate
    if (BANKS > 1) begin : gen_bank_mux
      reg [BANK_WIDTH-1:0] bank_select_reg;

      always @(posedge clk) begin
        if (read_enable) begin
          bank_select_reg <= read_bank;
        end
      end

      assign selected_data = bank_read_data[bank_select_reg*WIDTH+:WIDTH];
    end else begin : gen_single_bank
      assign selected_data = bank_read_data;
    end
  endgenerate

  assign read_data = read_data_reg;

endmodule
