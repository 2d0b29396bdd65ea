// Rockford-DSP shared definitions

`ifndef RK_DEFS_VH
`define RK_DEFS_VH

// Block geometry
`define RK_BLOCK_SAMPLES 160
`define RK_BLOCK_OVERLAP 96
`define RK_FWD_POINTS 256
`define RK_INV_POINTS 192
`define RK_BLOCK_SYMBOLS 120
`define RK_DISCARD_FRONT 36
`define RK_DISCARD_BACK 36
`define RK_FRAME_BLOCKS 128
`define RK_TRAIN_SYMBOLS 240

// Word widths per real component
`define RK_ADC_W 8
`define RK_SMP_W 10
`define RK_INT_W 12
`define RK_SPEC_W 14
`define RK_COEF_W 14
`define RK_SYM_W 12
`define RK_LLR_W 5
`define RK_LLR_PER_SYM 4

// Tags, beats and loop words
`define RK_TAG_W 8
`define RK_BEAT_W 2
`define RK_FREQ_W 21
`define RK_PHASE_W 16
`define RK_CNT_W 32

// Loop effect points in blocks, the same in both builds
`define RK_EP_TR 50
`define RK_EP_TRK 16
`define RK_EP_FREQ 64
`define RK_EP_SLIP 32
`define RK_EP_UPD 120
`define RK_EP_NOISE 48
`define RK_EP_HEST 576
`define RK_EP_EXCHANGE 32

// Resets
`define RK_SOFT_RST_CYCLES 64

// Weight entries of the 2x2 butterfly
`define RK_W_XX 2'd0
`define RK_W_XY 2'd1
`define RK_W_YX 2'd2
`define RK_W_YY 2'd3

// Codes of UPD_CFG.ERR_MODE
`define RK_ERR_MODE_CONST 3'd0
`define RK_ERR_MODE_RADIUS 3'd1
`define RK_ERR_MODE_DECISION 3'd2

`endif
