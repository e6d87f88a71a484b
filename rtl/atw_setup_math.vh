// Encoding of the setup microprogram, shared by the sequencer and its ROM.

// OPCODES
localparam OP_W = 4;
localparam [OP_W-1:0] OP_NOP = 4'd0;
localparam [OP_W-1:0] OP_LOAD = 4'd1;  // normalize raw input a
localparam [OP_W-1:0] OP_MUL = 4'd2;
localparam [OP_W-1:0] OP_ADD = 4'd3;
localparam [OP_W-1:0] OP_SUB = 4'd4;
localparam [OP_W-1:0] OP_NEGC = 4'd5;  // negate b when operand a is negative
localparam [OP_W-1:0] OP_EMAX = 4'd6;
localparam [OP_W-1:0] OP_GI = 4'd7;  // integer conversion into slot dst
localparam [OP_W-1:0] OP_DONE = 4'd8;

// INSTRUCTION FIELDS
localparam REG_W = 6;
localparam WAIT_W = 4;
localparam INSTRUCTION_W = OP_W + 3 * REG_W + WAIT_W;
localparam OP_LSB = 3 * REG_W + WAIT_W;
localparam DST_LSB = 2 * REG_W + WAIT_W;
localparam SRC_A_LSB = REG_W + WAIT_W;
localparam SRC_B_LSB = WAIT_W;
localparam PC_W = 9;

// PROGRAM ENTRIES
localparam [PC_W-1:0] PROGRAM_BAND = 9'd0;
localparam [PC_W-1:0] PROGRAM_TILE = 9'd156;

// REGISTERS
localparam REGISTERS = 59;
localparam [REG_W-1:0] REG_NONE = 6'd0;
localparam [REG_W-1:0] REG_B00 = 6'd0;
localparam [REG_W-1:0] REG_B01 = 6'd1;
localparam [REG_W-1:0] REG_B02 = 6'd2;
localparam [REG_W-1:0] REG_B10 = 6'd3;
localparam [REG_W-1:0] REG_B11 = 6'd4;
localparam [REG_W-1:0] REG_B12 = 6'd5;
localparam [REG_W-1:0] REG_B20 = 6'd6;
localparam [REG_W-1:0] REG_B21 = 6'd7;
localparam [REG_W-1:0] REG_B22 = 6'd8;
localparam [REG_W-1:0] REG_P00 = 6'd9;
localparam [REG_W-1:0] REG_P01 = 6'd10;
localparam [REG_W-1:0] REG_P02 = 6'd11;
localparam [REG_W-1:0] REG_P10 = 6'd12;
localparam [REG_W-1:0] REG_P11 = 6'd13;
localparam [REG_W-1:0] REG_P12 = 6'd14;
localparam [REG_W-1:0] REG_P20 = 6'd15;
localparam [REG_W-1:0] REG_P21 = 6'd16;
localparam [REG_W-1:0] REG_P22 = 6'd17;
localparam [REG_W-1:0] REG_AT0 = 6'd18;
localparam [REG_W-1:0] REG_AT1 = 6'd19;
localparam [REG_W-1:0] REG_AT2 = 6'd20;
localparam [REG_W-1:0] REG_Y0 = 6'd21;
localparam [REG_W-1:0] REG_GT00 = 6'd22;
localparam [REG_W-1:0] REG_GT01 = 6'd23;
localparam [REG_W-1:0] REG_GT02 = 6'd24;
localparam [REG_W-1:0] REG_GT10 = 6'd25;
localparam [REG_W-1:0] REG_GT11 = 6'd26;
localparam [REG_W-1:0] REG_GT12 = 6'd27;
localparam [REG_W-1:0] REG_GT20 = 6'd28;
localparam [REG_W-1:0] REG_GT21 = 6'd29;
localparam [REG_W-1:0] REG_GT22 = 6'd30;
localparam [REG_W-1:0] REG_T00 = 6'd31;
localparam [REG_W-1:0] REG_T01 = 6'd32;
localparam [REG_W-1:0] REG_T02 = 6'd33;
localparam [REG_W-1:0] REG_T03 = 6'd34;
localparam [REG_W-1:0] REG_T04 = 6'd35;
localparam [REG_W-1:0] REG_T05 = 6'd36;
localparam [REG_W-1:0] REG_T06 = 6'd37;
localparam [REG_W-1:0] REG_T07 = 6'd38;
localparam [REG_W-1:0] REG_T08 = 6'd39;
localparam [REG_W-1:0] REG_T09 = 6'd40;
localparam [REG_W-1:0] REG_T10 = 6'd41;
localparam [REG_W-1:0] REG_T11 = 6'd42;
localparam [REG_W-1:0] REG_T12 = 6'd43;
localparam [REG_W-1:0] REG_T13 = 6'd44;
localparam [REG_W-1:0] REG_T14 = 6'd45;
localparam [REG_W-1:0] REG_T15 = 6'd46;
localparam [REG_W-1:0] REG_T16 = 6'd47;
localparam [REG_W-1:0] REG_T17 = 6'd48;
localparam [REG_W-1:0] REG_T18 = 6'd49;
localparam [REG_W-1:0] REG_T19 = 6'd50;
localparam [REG_W-1:0] REG_T20 = 6'd51;
localparam [REG_W-1:0] REG_T21 = 6'd52;
localparam [REG_W-1:0] REG_T22 = 6'd53;
localparam [REG_W-1:0] REG_T23 = 6'd54;
localparam [REG_W-1:0] REG_T24 = 6'd55;
localparam [REG_W-1:0] REG_T25 = 6'd56;
localparam [REG_W-1:0] REG_T26 = 6'd57;
localparam [REG_W-1:0] REG_T27 = 6'd58;

// GI SLOTS
localparam [REG_W-1:0] SLOT_0 = 6'd0;
localparam [REG_W-1:0] SLOT_1 = 6'd1;
localparam [REG_W-1:0] SLOT_2 = 6'd2;
localparam [REG_W-1:0] SLOT_3 = 6'd3;
localparam [REG_W-1:0] SLOT_4 = 6'd4;
localparam [REG_W-1:0] SLOT_5 = 6'd5;
localparam [REG_W-1:0] SLOT_6 = 6'd6;
localparam [REG_W-1:0] SLOT_7 = 6'd7;
localparam [REG_W-1:0] SLOT_8 = 6'd8;

// RAW INPUTS
localparam [REG_W-1:0] RAW_A00 = 6'd0;
localparam [REG_W-1:0] RAW_A01 = 6'd1;
localparam [REG_W-1:0] RAW_A02 = 6'd2;
localparam [REG_W-1:0] RAW_A10 = 6'd3;
localparam [REG_W-1:0] RAW_A11 = 6'd4;
localparam [REG_W-1:0] RAW_A12 = 6'd5;
localparam [REG_W-1:0] RAW_A20 = 6'd6;
localparam [REG_W-1:0] RAW_A21 = 6'd7;
localparam [REG_W-1:0] RAW_A22 = 6'd8;
localparam [REG_W-1:0] RAW_B00 = 6'd9;
localparam [REG_W-1:0] RAW_B01 = 6'd10;
localparam [REG_W-1:0] RAW_B02 = 6'd11;
localparam [REG_W-1:0] RAW_B10 = 6'd12;
localparam [REG_W-1:0] RAW_B11 = 6'd13;
localparam [REG_W-1:0] RAW_B12 = 6'd14;
localparam [REG_W-1:0] RAW_B20 = 6'd15;
localparam [REG_W-1:0] RAW_B21 = 6'd16;
localparam [REG_W-1:0] RAW_B22 = 6'd17;
localparam [REG_W-1:0] RAW_T0 = 6'd18;
localparam [REG_W-1:0] RAW_T1 = 6'd19;
localparam [REG_W-1:0] RAW_T2 = 6'd20;
localparam [REG_W-1:0] RAW_QW = 6'd21;
localparam [REG_W-1:0] RAW_QX = 6'd22;
localparam [REG_W-1:0] RAW_QY = 6'd23;
localparam [REG_W-1:0] RAW_QZ = 6'd24;
localparam [REG_W-1:0] RAW_QX2 = 6'd25;
localparam [REG_W-1:0] RAW_QY2 = 6'd26;
localparam [REG_W-1:0] RAW_QZ2 = 6'd27;
localparam [REG_W-1:0] RAW_ONE = 6'd28;
localparam [REG_W-1:0] RAW_X0 = 6'd29;
localparam [REG_W-1:0] RAW_Y0 = 6'd30;
localparam [REG_W-1:0] RAW_N0 = 6'd31;
localparam [REG_W-1:0] RAW_N1 = 6'd32;
localparam [REG_W-1:0] RAW_N2 = 6'd33;
localparam [REG_W-1:0] RAW_RHO = 6'd34;
