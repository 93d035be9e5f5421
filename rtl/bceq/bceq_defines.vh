// Widths, field positions and constants of the equalizer block
`ifndef BCEQ_DEFINES_VH
`define BCEQ_DEFINES_VH

// SEGMENT AND SAMPLE FORMATS
`define BCEQ_NFFT 2048
`define BCEQ_LOG2_NFFT 11
`define BCEQ_POLS 2
`define BCEQ_IN_W 8  // input I or Q
`define BCEQ_IN_SAMPLE_W 16
`define BCEQ_IN_SHIFT 9  // input placed into the forward FFT width
`define BCEQ_FFT_W 18  // forward FFT I or Q
`define BCEQ_IFFT_W 24  // CD product and inverse FFT I or Q
`define BCEQ_CD_W 16  // CD coefficient I or Q, 1.0 = 16384
`define BCEQ_CD_ONE 16384
`define BCEQ_CD_SHIFT 6  // CD product scaling
`define BCEQ_X_SHIFT 4  // inverse FFT output to equalizer input
`define BCEQ_X_W 12  // equalizer input I or Q
`define BCEQ_Y_W 10  // output I or Q
`define BCEQ_OUT_SAMPLE_W 20
`define BCEQ_MAX_GUARD 1023

// EQUALIZER AND ADAPTATION
`define BCEQ_TAPS 11
`define BCEQ_CENTRE 5  // (TAPS - 1) / 2
`define BCEQ_FILTERS 4  // h_XX, h_XY, h_YX, h_YY
`define BCEQ_TAP_W 24  // tap state I or Q, 1.0 = 2^22
`define BCEQ_TAP_ONE 4194304
`define BCEQ_TAPF_SHIFT 8  // tap state to filter tap, floor
`define BCEQ_TAPF_W 16  // filter tap I or Q, 1.0 = 2^14
`define BCEQ_ACC_SHIFT 14  // filter sum to output
`define BCEQ_R2_W 20  // radius squared and thresholds, unsigned
`define BCEQ_ERR_SHIFT 13
`define BCEQ_ERR_W 14  // error I or Q
`define BCEQ_STEP_W 5
`define BCEQ_RINGS 16
`define BCEQ_RING_COUNT_W 5
`define BCEQ_EPOW_SHIFT 8
`define BCEQ_EPOW_W 32
`define BCEQ_LMS_DELAY 24  // D, in beats of the window, at both LANES
`define BCEQ_TAP_WORDS 88  // FILTERS x TAPS x (I, Q)
`define BCEQ_TAP_WORD_W 7
`define BCEQ_TAP_BUS_W 2112  // FILTERS x TAPS x 2 x TAP_W
`define BCEQ_TAPF_BUS_W 1408  // FILTERS x TAPS x 2 x TAPF_W

// WINDOW
`define BCEQ_START_W 10
`define BCEQ_LEN_W 11
`define BCEQ_GUARD_W 10
`define BCEQ_MIN_LEN 4
`define BCEQ_MAX_LEN 1024
`define BCEQ_RESET_START 68
`define BCEQ_RESET_LEN 888

// OUTPUT FIFO, FOUR MAXIMAL WINDOWS
`define BCEQ_OUT_SYMBOLS 4096

// INPUT TUSER
`define BCEQ_TUSER_W 1
`define BCEQ_TU_SOS 0

// SEGMENT DESCRIPTOR
`define BCEQ_DESC_W 48
`define BCEQ_SEQ_W 8
`define BCEQ_D_SEQ 7:0
`define BCEQ_D_BANK 8
`define BCEQ_D_BANK_VALID 9
`define BCEQ_D_CD_EN 10
`define BCEQ_D_EQ_EN 11
`define BCEQ_D_RDE 12
`define BCEQ_D_FREEZE 13
`define BCEQ_D_STEP_CMA 18:14
`define BCEQ_D_STEP_RDE 23:19
`define BCEQ_D_START 33:24
`define BCEQ_D_LEN 44:34
`define BCEQ_D_LOAD_TAPS 45
`define BCEQ_D_ABORTED 46
`define BCEQ_D_ILLEGAL 47

// CTRL REGISTER FIELDS, ALSO THE MODE PART OF THE DESCRIPTOR ORDER
`define BCEQ_CTRL_CD_EN 0
`define BCEQ_CTRL_EQ_EN 1
`define BCEQ_CTRL_RDE 2
`define BCEQ_CTRL_FREEZE 3
`define BCEQ_CTRL_STEP_CMA 8:4
`define BCEQ_CTRL_STEP_RDE 13:9
`define BCEQ_CTRL_W 14
`define BCEQ_WIN_START 9:0
`define BCEQ_WIN_LEN 26:16

// APB ADDRESS MAP (byte addresses)
`define BCEQ_APB_ADDR_W 16
`define BCEQ_REG_ID 16'h0000
`define BCEQ_REG_CTRL 16'h0004
`define BCEQ_REG_WINDOW 16'h0008
`define BCEQ_REG_COMMIT 16'h000C
`define BCEQ_REG_STATUS 16'h0010
`define BCEQ_REG_EVENTS 16'h0014
`define BCEQ_REG_IRQ_EN 16'h0018
`define BCEQ_REG_TAP_CTRL 16'h001C
`define BCEQ_REG_ERROR_POWER 16'h0020
`define BCEQ_REG_EPOW_THRESHOLD 16'h0024
`define BCEQ_REG_SEG_IN 16'h0028
`define BCEQ_REG_SEG_OUT 16'h002C
`define BCEQ_REG_ORPHANS 16'h0030
`define BCEQ_REG_SNAPSHOT_SEGMENT 16'h0034
`define BCEQ_REG_LOAD_SEGMENT 16'h0038
`define BCEQ_REG_ACTIVE_CTRL 16'h003C
`define BCEQ_REG_ACTIVE_WINDOW 16'h0040
`define BCEQ_REG_GUARD 16'h0044
`define BCEQ_REG_RING_COUNT 16'h0048
`define BCEQ_REG_CMA_RADIUS 16'h004C
`define BCEQ_REG_ACTIVE_GUARD 16'h0050
`define BCEQ_RING_BASE 16'h0100  // 16 x (radius squared, upper threshold)
`define BCEQ_STAGED_BASE 16'h0400  // 88 words
`define BCEQ_SNAPSHOT_BASE 16'h0800  // 88 words
`define BCEQ_CD_BASE 16'h2000  // 2,048 words
`define BCEQ_ID_VALUE 32'h4245_0100

// COMMIT AND TAP CONTROL BITS
`define BCEQ_COMMIT_MODES 0
`define BCEQ_COMMIT_SWAP 1
`define BCEQ_TAP_LOAD 0
`define BCEQ_TAP_SNAPSHOT 1

// STATUS BITS
`define BCEQ_ST_COMMIT_PENDING 0
`define BCEQ_ST_ACTIVE_BANK 1
`define BCEQ_ST_BANK_VALID 2
`define BCEQ_ST_LOAD_PENDING 3
`define BCEQ_ST_SNAPSHOT_PENDING 4
`define BCEQ_ST_SNAPSHOT_VALID 5
`define BCEQ_ST_SHADOW_BUSY 6
`define BCEQ_ST_SWAP_PENDING 7

// EVENT BITS
`define BCEQ_EV_SEGMENT_ABORTED 0
`define BCEQ_EV_FRAME_ORPHAN 1
`define BCEQ_EV_WINDOW_ILLEGAL 2
`define BCEQ_EV_TAP_SATURATED 3
`define BCEQ_EV_ERROR_POWER_HIGH 4
`define BCEQ_EV_SNAPSHOT_DONE 5
`define BCEQ_EV_LOAD_DONE 6
`define BCEQ_EV_BANK_INVALID 7
`define BCEQ_EV_COUNT 8

`endif
