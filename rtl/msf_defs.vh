// Medway-SF shared definitions

`ifndef MSF_DEFS_VH
`define MSF_DEFS_VH

// Crossing counters
`define MSF_SEQ_W 8
`define MSF_BCID_W 12
`define MSF_BCR_W 3
`define MSF_PHASE_W 4
`define MSF_HIST_DEPTH 8
`define MSF_HIST_ENTRY_W 16
`define MSF_EPOCH_W 4

// Schedule, in cycles from phase 0 of a crossing
`define MSF_XING_CYCLES 9
`define MSF_LAST_PHASE 8
`define MSF_INIT_XINGS 64
`define MSF_MAX_LATENESS 6
`define MSF_CYC_CLOSE 63
`define MSF_CYC_DEADLINE 90
`define MSF_CYC_CAND 104
`define MSF_CYC_FIT 122
`define MSF_CYC_FRAME 126
`define MSF_FRAME_DELAY 14
`define MSF_FRAME_WORDS 9

// Candidate read by the fitter: crossing n is read in phase 4 of n + 11
`define MSF_FIT_XING_DELAY 11
`define MSF_FIT_RD_PHASE 4

// Accumulator cell
`define MSF_VOTE_COUNT_W 3
`define MSF_TAG_W 4
`define MSF_ACC_BANKS 8
`define MSF_ACC_BANK_W 3

// Hit buffer crossings
`define MSF_HB_BANKS 16
`define MSF_HB_BANK_W 4

// Port queue
`define MSF_FIFO_DEPTH 32
`define MSF_FIFO_PTR_W 5
`define MSF_TRACK_SLOTS 16
`define MSF_TRACK_W 4

// Queue entry fields above the centroid, by centroid width
`define MSF_ENTRY_W(cent_w) ((cent_w) + 12)
`define MSF_ENTRY_LAYER_BIT(cent_w) (cent_w)
`define MSF_ENTRY_BANK_BIT(cent_w) ((cent_w) + 1)
`define MSF_ENTRY_SEQ_LSB(cent_w) ((cent_w) + 2)
`define MSF_ENTRY_MARKER_BIT(cent_w) ((cent_w) + 2 + `MSF_SEQ_W)
`define MSF_ENTRY_PARITY_BIT(cent_w) ((cent_w) + 3 + `MSF_SEQ_W)

// Configuration fields
`define MSF_CFG4_W 4
`define MSF_ROAD_W 8
`define MSF_CHI2_CUT_W 8
`define MSF_Z_W 8
`define MSF_COEF_W 40
`define MSF_COEF_FRAC 28
`define MSF_COEF_SET_W 120
`define MSF_MASK_WORD_W 32

// SECDED check bits of each table word
`define MSF_ECC_MASK_W 7
`define MSF_ECC_OFFSET_W 6
`define MSF_ECC_COEF_W 8

// Fit result fields shared by both builds
`define MSF_FIT_SLOPE_W 11
`define MSF_QUAL_W 2
`define MSF_SEG_COUNT_W 3

// Frame flags
`define MSF_FLAGS_W 8
`define MSF_FLAG_LATE 0
`define MSF_FLAG_QUEUE 1
`define MSF_FLAG_HITBUF 2
`define MSF_FLAG_CANDIDATES 3
`define MSF_FLAG_TABLE 4
`define MSF_FLAG_CAL 5
`define MSF_FLAG_EPOCH 6

// Alignment words
`define MSF_ALIGN_L_HI 16'h3CA5
`define MSF_ALIGN_L_LO 12'h5C3
`define MSF_ALIGN_S_HI 4'h3
`define MSF_ALIGN_S_LO 8'hA5

// CRC-16
`define MSF_CRC_POLY 16'h1021
`define MSF_CRC_INIT 16'hFFFF

// Counters, register address 0x8100 + 2 * index
`define MSF_CNT_W 16
`define MSF_NUM_COUNTERS 33
`define MSF_CNT_LATE 0
`define MSF_CNT_OUT_OF_WINDOW 1
`define MSF_CNT_QUEUE_DROPS 2
`define MSF_CNT_HITBUF_OVF 3
`define MSF_CNT_FORCED_CLOSES 4
`define MSF_CNT_CAND_OVF 5
`define MSF_CNT_QUEUE_PARITY 6
`define MSF_CNT_PIPE_PARITY 7
`define MSF_CNT_CELL_PARITY 8
`define MSF_CNT_VOTE_MISMATCH 9
`define MSF_CNT_ECC_CORRECTED 10
`define MSF_CNT_ECC_UNCORRECTABLE 11
`define MSF_CNT_APPLIES 12
`define MSF_CNT_APPLIES_REFUSED 13
`define MSF_CNT_RESYNCS 14
`define MSF_CNT_WATCHDOG_RESYNCS 15
`define MSF_CNT_FCMD_CORRECTED 16
`define MSF_CNT_FCMD_DROPPED 17
`define MSF_CNT_ORBITS 18
`define MSF_CNT_ORBIT_ERRORS 19
`define MSF_CNT_VOTES_TIMER 20
`define MSF_CNT_VOTES_INTAKE 21
`define MSF_CNT_VOTES_MERGE 22
`define MSF_CNT_VOTES_VOTER 23
`define MSF_CNT_VOTES_COLLECTOR 24
`define MSF_CNT_VOTES_FITTER 25
`define MSF_CNT_VOTES_FRAMER 26
`define MSF_CNT_VOTES_CONFIG 27
`define MSF_CNT_VOTES_FCMD 28
`define MSF_CNT_VOTES_I2C 29
`define MSF_CNT_VOTES_COUNTERS 30
`define MSF_CNT_I2C_TIMEOUTS 31
`define MSF_CNT_PAIRS_AT_LAST_STRIP 32
`define MSF_CNT_INC_W 3
// Increment of one counter per cycle, enough for a bad cell in every bank of every lane
`define MSF_CNT_STEP_W 10

// Corrected-register counts of the units, each wide enough for its voted registers
`define MSF_VOTES_TIMER_W 4
`define MSF_VOTES_INTAKE_W 4
`define MSF_VOTES_MERGE_W 4
`define MSF_VOTES_COLLECTOR_W 5
`define MSF_VOTES_FITTER_W 2
`define MSF_VOTES_FRAMER_W 3
`define MSF_VOTES_HITBUF_W 2
`define MSF_VOTES_CONFIG_W 5
`define MSF_VOTES_FCMD_W 4
`define MSF_VOTES_WATCHDOG_W 3
`define MSF_VOTES_I2C_W 4

// Register map
`define MSF_REG_ADDR_W 16
`define MSF_REG_LIVE_BIT 14
`define MSF_REG_GLOBAL_BIT 15
`define MSF_REG_MASK_BASE 16'h0000
`define MSF_REG_MASK_STRIDE 64
`define MSF_REG_OFFSET_BASE 16'h0200
`define MSF_REG_Z_BASE 16'h0600
`define MSF_REG_THRESHOLD 16'h0610
`define MSF_REG_CLUSTER_WIDTH 16'h0611
`define MSF_REG_ROAD_WIDTH 16'h0612
`define MSF_REG_MIN_LAYERS 16'h0613
`define MSF_REG_QUAL_LAYERS 16'h0614
`define MSF_REG_QUAL_CHI2 16'h0615
`define MSF_REG_COEF_BASE 16'h1000
`define MSF_REG_COEF_STRIDE 16
`define MSF_REG_ID 16'h8000
`define MSF_REG_BUILD 16'h8002
`define MSF_REG_ORBIT_LENGTH 16'h8004
`define MSF_REG_BCR_VALUE 16'h8006
`define MSF_REG_CAL_DELAY 16'h8008
`define MSF_REG_WATCHDOG 16'h8009
`define MSF_REG_SCRUB 16'h800A
`define MSF_REG_STATUS 16'h8010
`define MSF_REG_EPOCH 16'h8011
`define MSF_REG_COUNTER_BASE 16'h8100
`define MSF_ID_VALUE 16'h5346
`define MSF_ORBIT_RESET 12'd3564
`define MSF_ORBIT_MIN 12'd16

// Fast command codes
`define MSF_FCMD_CODE_W 4
`define MSF_FCMD_BCR 4'h1
`define MSF_FCMD_ORBIT 4'h2
`define MSF_FCMD_APPLY 4'h3
`define MSF_FCMD_CAL 4'h4
`define MSF_FCMD_RESYNC 4'h5

`endif
