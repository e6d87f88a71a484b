// Shared widths, codes and register offsets of the engine.
`ifndef ATW_DEFINES_VH
`define ATW_DEFINES_VH

// FIELD WIDTHS
`define ATW_BAND_W 6            // band index within a frame
`define ATW_TILE_W 6            // tile column within a band
`define ATW_COORD_W 12          // texel or pixel coordinate
`define ATW_LINE_W 10           // cache line coordinate
`define ATW_PITCH_W 20          // pitch in bytes
`define ATW_POSE_W 112          // quaternion and translation, beat 0 bits 111:0
`define ATW_MATRIX_W 288        // nine 32-bit entries, row-major
`define ATW_GI_W 41             // one integer entry of the tile matrix
`define ATW_G_W 369             // nine integer entries, row-major
`define ATW_ACC_W 48            // projective accumulators
`define ATW_FRAC_W 8            // bilinear fraction
`define ATW_TEXEL_W 32          // RGBA8

// SETUP FLOAT
`define ATW_SF_MANT_W 32
`define ATW_SF_EXP_W 12
`define ATW_SF_W 44             // {exponent, mantissa}

// PIXEL KINDS
`define ATW_KIND_SAMPLE 2'd0
`define ATW_KIND_TRANSPARENT 2'd1
`define ATW_KIND_POISONED 2'd2
`define ATW_KIND_OFF_FRAME 2'd3

// SUB-TILE SIZES
`define ATW_SIZE_8 2'd0
`define ATW_SIZE_16 2'd1
`define ATW_SIZE_32 2'd2

// BAND DONE STATUS BITS
`define ATW_STATUS_STALE 0
`define ATW_STATUS_LATE 1
`define ATW_STATUS_READ_ERROR 2
`define ATW_STATUS_WRITE_ERROR 3

// AXI CONSTANTS
`define ATW_AXI_BURST_INCR 2'b01
`define ATW_AXI_CACHE 4'b0011
`define ATW_AXI_PROT 3'b000

// REGISTER OFFSETS
`define ATW_REG_ID 12'h000
`define ATW_REG_CTRL 12'h004
`define ATW_REG_STATUS 12'h008
`define ATW_REG_COMMIT 12'h00C
`define ATW_REG_COMMIT_STATUS 12'h010
`define ATW_REG_LAST_BAND 12'h014
`define ATW_REG_LAST_TIMESTAMP 12'h018
`define ATW_REG_IRQ_RAW 12'h020
`define ATW_REG_IRQ_ENABLE 12'h024
`define ATW_REG_IRQ_STATUS 12'h028
`define ATW_REG_READ_ERROR_ADDR_LO 12'h030
`define ATW_REG_READ_ERROR_ADDR_HI 12'h034
`define ATW_REG_READ_ERROR_INFO 12'h038
`define ATW_REG_WRITE_ERROR_ADDR_LO 12'h03C
`define ATW_REG_WRITE_ERROR_ADDR_HI 12'h040
`define ATW_REG_WRITE_ERROR_INFO 12'h044
`define ATW_REG_ERROR_LOG_CLEAR 12'h048
`define ATW_REG_COUNTER_BASE 12'h080
`define ATW_REG_COUNTER_CLEAR 12'h0A0
`define ATW_REG_OUT_SIZE 12'h100
`define ATW_REG_TIMING 12'h104
`define ATW_REG_STALE_LIMIT 12'h108
`define ATW_REG_EYE_LEFT 12'h200
`define ATW_REG_EYE_RIGHT 12'h300
`define ATW_EYE_A 8'h00
`define ATW_EYE_B 8'h24
`define ATW_EYE_SRC_BASE_LO 8'h48
`define ATW_EYE_SRC_BASE_HI 8'h4C
`define ATW_EYE_SRC_SIZE 8'h50
`define ATW_EYE_SRC_PITCH 8'h54
`define ATW_EYE_PLANE_BASE_LO 8'h58
`define ATW_EYE_PLANE_BASE_HI 8'h5C
`define ATW_EYE_OUT_BASE_LO 8'h60
`define ATW_EYE_OUT_BASE_HI 8'h64
`define ATW_EYE_OUT_PITCH 8'h68

`define ATW_ID_VALUE 32'h4154_5701
`define ATW_IRQ_SOURCES 11

`endif
