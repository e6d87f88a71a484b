// Single-port RAM built from ASAP7 fakeram macros with a registered read port.
module atw_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 64
) (
    input                      clk,
    input                      enable,
    input                      write,
    input  [$clog2(DEPTH)-1:0] address,
    input  [        WIDTH-1:0] write_data,
    output [        WIDTH-1:0] read_data
);

  localparam integer ADDRESS_WIDTH = $clog2(DEPTH);
  localparam integer MACRO_DEPTH = 256;
  localparam integer MACRO_ADDRESS_WIDTH = 8;
  localparam integer MACRO_WIDTH = (WIDTH % 128 == 0) ? 128 : 64;
  localparam integer COLUMNS = WIDTH / MACRO_WIDTH;
  localparam integer BANKS = DEPTH / MACRO_DEPTH;
  localparam integer BANK_WIDTH = (BANKS > 1) ? $clog2(BANKS) : 1;

  // GEOMETRY CHECK
  // An unsupported shape instantiates a module that does not exist, so that
  // elaboration stops instead of building a partial array.
  generate
    if ((WIDTH % 64 != 0) || (DEPTH % MACRO_DEPTH != 0) || (DEPTH == 0)) begin : gen_bad_geometry
      atw_ram_sp_unsupported_geometry u_unsupported ();
    end
  endgenerate

  // ADDRESS SPLIT
  wire [BANK_WIDTH-1:0] bank;
  wire [MACRO_ADDRESS_WIDTH-1:0] macro_address;

  generate
    if (BANKS > 1) begin : gen_banked_address
      assign bank          = address[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];
      assign macro_address = address[MACRO_ADDRESS_WIDTH-1:0];
    end else begin : gen_single_bank_address
      assign bank          = {BANK_WIDTH{1'b0}};
      assign macro_address = address;
    end
  endgenerate

  // MACRO ARRAY
  wire [BANKS*WIDTH-1:0] bank_read_data;

  genvar bank_index;
  genvar column_index;
  generate
    if (MACRO_WIDTH == 128) begin : gen_wide
      for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : gen_bank
        for (
            column_index = 0; column_index < COLUMNS; column_index = column_index + 1
        ) begin : gen_column
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (enable && (bank == bank_index)),
              .we_in  (write),
              .addr_in(macro_address),
              .wd_in  (write_data[column_index*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (bank_read_data[bank_index*WIDTH+column_index*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end else begin : gen_narrow
      for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : gen_bank
        for (
            column_index = 0; column_index < COLUMNS; column_index = column_index + 1
        ) begin : gen_column
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (enable && (bank == bank_index)),
              .we_in  (write),
              .addr_in(macro_address),
              .wd_in  (write_data[column_index*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (bank_read_data[bank_index*WIDTH+column_index*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  endgenerate

  // READ PIPELINE
  // The read flag has no reset because the wrapper has none. It is a plain
  // pipeline stage, defined one cycle after enable is driven.
  reg              read_pending_reg;
  reg  [WIDTH-1:0] read_data_reg;
  wire [WIDTH-1:0] selected_data;

  always @(posedge clk) begin
    read_pending_reg <= enable && !write;

    if (read_pending_reg) begin
      read_data_reg <= selected_data;
    end
  end

  // BANK SELECT
  generate
    if (BANKS > 1) begin : gen_bank_mux
      reg [BANK_WIDTH-1:0] bank_select_reg;

      always @(posedge clk) begin
        if (enable && !write) begin
          bank_select_reg <= bank;
        end
      end

      assign selected_data = bank_read_data[bank_select_reg*WIDTH+:WIDTH];
    end else begin : gen_single_bank
      assign selected_data = bank_read_data;
    end
  endgenerate

  assign read_data = read_data_reg;

endmodule
