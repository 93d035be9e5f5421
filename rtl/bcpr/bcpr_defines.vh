// Shared widths, field positions and constants of the slice
`ifndef BCPR_DEFINES_VH
`define BCPR_DEFINES_VH

// TRANSFORM SIZE AND FFT WIDTHS, FROM THE SHARED BLOCKS
`include "bcpr_shared_defines.vh"

// SEGMENT AND SAMPLE FORMATS
`define BCPR_NCP 250  // N'_c, samples discarded at each end
`define BCPR_VALID_FIRST 250
`define BCPR_VALID_LAST 1797
`define BCPR_COMPONENTS 8
`define BCPR_SUBCARRIERS 4
`define BCPR_IN_W 10  // input I or Q
`define BCPR_IN_SAMPLE_W 20
`define BCPR_OUT_W 12  // stage-1 and stage-2 output I or Q
`define BCPR_OUT_SAMPLE_W 24
`define BCPR_INT_W 16  // saturated intensity, unsigned
`define BCPR_INT_MAX 32767
`define BCPR_THETA_W 12
`define BCPR_COEF_W 16  // C coefficient I or Q, 7 fraction bits
`define BCPR_TAP_W 16  // D tap, 14 fraction bits
`define BCPR_EST_W 13  // preliminary estimate I or Q
`define BCPR_VHAT_W 16  // Wiener estimate I or Q
`define BCPR_UNIT_ONE 16384  // unit vector and sine table scale
`define BCPR_MAX_WINDOW 1548
`define BCPR_PILOT_DEPTH 256

// INPUT TUSER
`define BCPR_TUSER_W 14
`define BCPR_TU_SOS 0
`define BCPR_TU_PINDEX 8:1
`define BCPR_TU_PHASE 13:9

// SEGMENT DESCRIPTOR
`define BCPR_DESC_W 75
`define BCPR_D_SEQ 3:0
`define BCPR_D_BANK 4
`define BCPR_D_S1 5
`define BCPR_D_S2 6
`define BCPR_D_NSUB 8:7
`define BCPR_D_P32 9
`define BCPR_D_ND5 10
`define BCPR_D_START 21:11
`define BCPR_D_LEN 32:22
`define BCPR_D_PINDEX 40:33
`define BCPR_D_PHASE 45:41
`define BCPR_D_ABORTED 46
`define BCPR_D_ILLEGAL 47
`define BCPR_D_FIRST 58:48
`define BCPR_D_LAST 69:59
`define BCPR_D_STORE_SLOT 72:70
`define BCPR_D_SPEC_SLOT 74:73

// CONFIGURATION APPLIED AT THE NEXT ADMISSION
`define BCPR_CFG_W 30
`define BCPR_C_S1 0
`define BCPR_C_S2 1
`define BCPR_C_NSUB 3:2
`define BCPR_C_P32 4
`define BCPR_C_ND5 5
`define BCPR_C_START 16:6
`define BCPR_C_LEN 27:17
`define BCPR_C_BANK 28
`define BCPR_C_BANK_VALID 29

// BUFFERS
`define BCPR_STORE_SLOTS 5
`define BCPR_SPEC_SLOTS 3
`define BCPR_STORE_RD_LAT 2
`define BCPR_SPEC_RD_LAT 2

// APB ADDRESS MAP (byte addresses)
`define BCPR_APB_ADDR_W 20
`define BCPR_REG_ID 20'h00000
`define BCPR_REG_CTRL 20'h00004
`define BCPR_REG_WINDOW 20'h00008
`define BCPR_REG_COMMIT 20'h0000C
`define BCPR_REG_STATUS 20'h00010
`define BCPR_REG_EVENTS 20'h00014
`define BCPR_REG_IRQ_EN 20'h00018
`define BCPR_REG_CAPTURE 20'h0001C
`define BCPR_REG_SEG_IN 20'h00020
`define BCPR_REG_SEG_OUT 20'h00024
`define BCPR_REG_ACTIVE_CTRL 20'h00028
`define BCPR_REG_ACTIVE_WINDOW 20'h0002C
`define BCPR_ID_VALUE 32'h4250_0100
`define BCPR_C_TABLE_BASE 20'h10000
`define BCPR_D_TABLE_BASE 20'h20000
`define BCPR_P_TABLE_BASE 20'h30000
`define BCPR_CAP_INT_BASE 20'h40000
`define BCPR_CAP_EST_BASE 20'h48000

// EVENT BITS
`define BCPR_EV_FRAME_SHORT 0
`define BCPR_EV_FRAME_ORPHAN 1
`define BCPR_EV_WINDOW_ILLEGAL 2
`define BCPR_EV_INT_SAT 3
`define BCPR_EV_EST_ZERO 4
`define BCPR_EV_CAPTURE_DONE 5
`define BCPR_EV_BANK_INVALID 6
`define BCPR_EV_COUNT 7

`endif
