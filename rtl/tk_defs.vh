// Tiaki-TRG shared definitions

`ifndef TK_DEFS_VH
`define TK_DEFS_VH

// Build sizes
`ifdef TK_PROOF
`define TK_N_TILES 2
`define TK_N_TOWERS 2
`define TK_N_CORES 2
`define TK_N_NPC 2
`define TK_N_OUT 2
`define TK_N_ENG 2
`else
`define TK_N_TILES 96
`define TK_N_TOWERS 16
`define TK_N_CORES 16
`define TK_N_NPC 8
`define TK_N_OUT 16
`define TK_N_ENG 16
`endif

// Fixed structure
`define TK_LAYERS 8
`define TK_UNIT_W 4
`define TK_N_UNITS 11
`define TK_TIMEBASE_W 16

// Time tag
`define TK_TAG_W 48
`define TK_TAG_CYC_W 27
`define TK_TAG_SEC_W 21

// Latency and windows
`define TK_LAT_W 8
`define TK_LAT_MIN 96
`define TK_LAT_MAX 255
`define TK_FLIGHT_DEPTH 128
`define TK_WIN_W 6
`define TK_WIN_MAX 32
`define TK_DELAY_W 6
`define TK_DELAY_MAX 48
`define TK_GLITCH_W 4
`define TK_HOLDOFF_W 6
`define TK_AB_WIN_W 4
`define TK_DEADTIME_W 16
`define TK_PRESCALE_W 16
`define TK_CAL_PERIOD_W 24
`define TK_SETTLE 128
`define TK_LOCAL_RST_CYCLES 16

// Front-end to opener offset of the spike encoder input
`define TK_SPIKE_OFFSET 2

// Link receiver to tower state delay, from the sync byte cycle
`define TK_LINK_DELAY 10

// Link frame
`define TK_FRAME_LEN 8
`define TK_SYNC_BYTE 8'hBC
`define TK_CRC8_POLY 8'h07
`define TK_SEQ_W 4
`define TK_FE_FLAGS_W 4
`define TK_FE_FLAG_ERROR 0
`define TK_BYTE_SYNC 0
`define TK_BYTE_SEQ 1
`define TK_BYTE_TKR_X 2
`define TK_BYTE_TKR_Y 3
`define TK_BYTE_CAL_LO 4
`define TK_BYTE_CAL_HI 5
`define TK_BYTE_RESERVED 6
`define TK_BYTE_CRC 7
`define TK_LOCK_GOOD 2
`define TK_LOCK_BAD 4
`define TK_LINK_CNT_W 16

// Condition summary bits
`define TK_SUM_W 16
`define TK_FE_SUM_W 11
`define TK_SUM_TRACK 0
`define TK_SUM_TRACK_VETOED 1
`define TK_SUM_TRACK_CLEAR 2
`define TK_SUM_CAL_LOW 3
`define TK_SUM_CAL_HIGH 4
`define TK_SUM_TILE 5
`define TK_SUM_PERIODIC 6
`define TK_SUM_PATTERN 7
`define TK_SUM_UNKNOWN_TOWER 8
`define TK_SUM_UNKNOWN_VETO 9
`define TK_SUM_FLYWHEEL 10
`define TK_SUM_SPIKE_OVERFLOW 11
`define TK_SUM_WEIGHT_UNCORR 12
`define TK_SUM_CORE_INVALID 13
`define TK_SUM_NEURAL_HELD 14

// Degradation flags, flag i is summary bit TK_SUM_FLAG_BASE + i
`define TK_FLAG_W 7
`define TK_SUM_FLAG_BASE 8

// Engine condition vector: summary in [15:0], neural outputs above
`define TK_COND_W 32
`define TK_COND_NEURAL_BASE 16

// Neural tick flags
`define TK_NNF_W 4
`define TK_NNF_OVERFLOW 0
`define TK_NNF_UNCORR 1
`define TK_NNF_INVALID 2
`define TK_NNF_HELD 3

// Neural path
`define TK_TICK 16
`define TK_TICK_W 4
`define TK_NN_DELAY 60
`define TK_PEND_MAX 3
`define TK_SRC_W 8
`define TK_WEIGHT_W 6
`define TK_MEMBRANE_W 16
`define TK_LEAK_W 4
`define TK_REFR_W 4
`define TK_AXONS 64
`define TK_ROW_DATA_W 56
`define TK_ROW_CHECK_W 7
`define TK_ROW_W 64
`define TK_L1_MACROS 4
`define TK_MACRO_DEPTH 64
`define TK_BANK_ROWS 16
`define TK_WADDR_ROW_W 6
`define TK_WADDR_IDX_W 4

// Opener sources
`define TK_OPEN_W 6
`define TK_OPEN_TRACK 0
`define TK_OPEN_CAL_LOW 1
`define TK_OPEN_CAL_HIGH 2
`define TK_OPEN_TILE 3
`define TK_OPEN_PERIODIC 4
`define TK_OPEN_PATTERN 5

// Modes
`define TK_MODE_W 2
`define TK_MODE_SCIENCE 2'd0
`define TK_MODE_CALIB 2'd1
`define TK_MODE_HIGH_RATE 2'd2
`define TK_MODE_BURST 2'd3
`define TK_N_MODES 4

// Decision classes
`define TK_CLASS_W 3
`define TK_CLASS_ACCEPTED 3'd0
`define TK_CLASS_NO_ENGINE 3'd1
`define TK_CLASS_PRESCALED 3'd2
`define TK_CLASS_DEAD 3'd3
`define TK_CLASS_POLICY 3'd4
`define TK_N_CLASSES 5

// Ground overrides
`define TK_OVR_W 2
`define TK_OVR_AUTO 2'd0
`define TK_OVR_FORCE_ON 2'd1
`define TK_OVR_FORCE_OFF 2'd2

// Watched units
`define TK_UNIT_COND 0
`define TK_UNIT_LINK 1
`define TK_UNIT_HEALTH 2
`define TK_UNIT_COINC 3
`define TK_UNIT_SPIKE 4
`define TK_UNIT_L1 5
`define TK_UNIT_L2 6
`define TK_UNIT_TRIGGER 7
`define TK_UNIT_CFG 8
`define TK_UNIT_EVT_OUT 9
`define TK_UNIT_COUNT 10
`define TK_UNIT_NONE 15

// Upset count groups: the watched units, then the fault manager
`define TK_N_GROUPS 12
`define TK_GROUP_FAULT 11
`define TK_UPSET_CNT_W 16

// Fault causes
`define TK_CAUSE_W 4
`define TK_CAUSE_WATCHDOG 4'd1
`define TK_CAUSE_CFG_ECC 4'd2
`define TK_CAUSE_CFG_CRC 4'd3
`define TK_CAUSE_WEIGHT_ECC 4'd4
`define TK_CAUSE_SAFE_MODE 4'd5
`define TK_CAUSE_FLIGHT_ECC 4'd6

// Fault and mask logs
`define TK_FAULT_DEPTH 32
`define TK_MASKLOG_DEPTH 32
`define TK_WD_TIMEOUT_W 16
`define TK_WD_LIMIT_W 4
`define TK_WD_WINDOW_W 24

// Health monitor
`define TK_RATE_W 24
`define TK_SWEEP 256
`define TK_HM_WINDOW_W 16
`define TK_HM_WINDOW_MIN 16

// Counters
`define TK_CNT_W 32
`define TK_CYCLE_CNT_W 48
`define TK_SMALL_CNT_W 16

// Trigger message
`define TK_MSG_WORDS 8
`define TK_MSG_SLOTS 4
`define TK_MSG_MARK 8'hE5
`define TK_MSG_VERSION 4'h1
`define TK_MSG_HDR_MARK_LSB 24
`define TK_MSG_HDR_VERSION_LSB 20
`define TK_MSG_HDR_WORDS_LSB 8
`define TK_MSG_HDR_RETRY 1
`define TK_MSG_ABORT_XOR 32'hFFFF_FFFF
`define TK_MSG_W_HEADER 0
`define TK_MSG_W_EVENT 1
`define TK_MSG_W_TIME_HI 2
`define TK_MSG_W_TIME_LO 3
`define TK_MSG_W_ENGINES 4
`define TK_MSG_W_NEURAL 5
`define TK_MSG_W_CONFIG 6
`define TK_MSG_W_CRC 7
`define TK_MSG_CFG_UNCORR 31

// Identification
`define TK_ID_VALUE 32'h544B_5452
`define TK_VERSION_VALUE 32'h0001_0000

// Register map, byte addresses
`define TK_APB_ADDR_W 16
`define TK_REG_ID 16'h0000
`define TK_REG_VERSION 16'h0004
`define TK_REG_CTRL 16'h0008
`define TK_REG_STATUS 16'h000C
`define TK_REG_COMMIT_TIME 16'h0010
`define TK_REG_CFG_CRC 16'h0014
`define TK_REG_COMMIT_COUNT 16'h0018
`define TK_REG_CFG_ECC 16'h001C
`define TK_REG_CNT_SNAP 16'h0020
`define TK_REG_SHADOW_SCRUB 16'h0024

`define TK_REG_EVENT_NUMBER 16'h0100
`define TK_REG_ELAPSED_LO 16'h0104
`define TK_REG_ELAPSED_HI 16'h0108
`define TK_REG_LIVE_LO 16'h010C
`define TK_REG_LIVE_HI 16'h0110
`define TK_REG_DEAD_LO 16'h0114
`define TK_REG_DEAD_HI 16'h0118
`define TK_REG_TIME_LO 16'h011C
`define TK_REG_TIME_HI 16'h0120
`define TK_REG_CLASS_BASE 16'h0124
`define TK_REG_SPIKE_OVERFLOW 16'h0138
`define TK_REG_PPS_STATUS 16'h013C
`define TK_REG_TMR_MISMATCH 16'h0140
`define TK_REG_ENG_FIRED_BASE 16'h0200
`define TK_REG_ENG_PASSED_BASE 16'h0240
`define TK_REG_PRESC_COUNT_BASE 16'h0280

`define TK_REG_LINK_BASE 16'h0400
`define TK_REG_LINK_STRIDE 16
`define TK_REG_LINK_STATE 0
`define TK_REG_LINK_CRC_SYNC 4
`define TK_REG_LINK_SEQ 8
`define TK_REG_LINK_LOCK_LOSS 12

`define TK_REG_FAULT_STATUS 16'h0500
`define TK_REG_FAULT_HEAD 16'h0504
`define TK_REG_FAULT_TIME_LO 16'h0508
`define TK_REG_FAULT_TIME_HI 16'h050C
`define TK_REG_FAULT_POP 16'h0510
`define TK_REG_WD_RESETS 16'h0514
`define TK_REG_QUEUE_ECC_COUNT 16'h0518
`define TK_REG_RATE_ECC_COUNT 16'h051C
`define TK_REG_FLIGHT_ECC_COUNT 16'h0520
`define TK_REG_FAULT_ECC_COUNT 16'h0524
`define TK_REG_MASKLOG_ECC_COUNT 16'h0528
`define TK_N_ECC_STORES 5
`define TK_REG_UPSET_COUNT_BASE 16'h0540

`define TK_REG_MASKLOG_STATUS 16'h0600
`define TK_REG_MASKLOG_HEAD 16'h0604
`define TK_REG_MASKLOG_TIME_LO 16'h0608
`define TK_REG_MASKLOG_TIME_HI 16'h060C
`define TK_REG_MASKLOG_POP 16'h0610
`define TK_LOG_HEAD_UNCORR 30

`define TK_REG_NN_WADDR 16'h0700
`define TK_REG_NN_WDATA_LO 16'h0704
`define TK_REG_NN_WDATA_HI 16'h0708
`define TK_REG_NN_WCMD 16'h070C
`define TK_REG_NN_RDATA_LO 16'h0710
`define TK_REG_NN_RDATA_HI 16'h0714
`define TK_REG_NN_WSTATUS 16'h0718
`define TK_REG_NN_ECC_COUNT 16'h071C
`define TK_REG_NN_INVALID 16'h0720

`define TK_REG_HM_STATUS_BASE 16'h0800

// Shadow configuration set
`define TK_CFG_BASE 16'h1000
`define TK_CFG_WORDS 448
`define TK_CFG_INDEX_W 9
`define TK_REG_MODE 16'h1000
`define TK_REG_LATENCY 16'h1004
`define TK_REG_WINDOWS 16'h1008
`define TK_REG_MERGE 16'h100C
`define TK_REG_POLICY 16'h1010
`define TK_REG_CAL_PERIOD 16'h1014
`define TK_REG_PATTERN_MASK 16'h1018
`define TK_REG_TIME_NOMINAL 16'h101C
`define TK_REG_TIME_TOLERANCE 16'h1020
`define TK_REG_HM_WINDOW 16'h1024
`define TK_REG_HM_HOT_ON 16'h1028
`define TK_REG_HM_HOT_OFF 16'h102C
`define TK_REG_HM_DEAD_ON 16'h1030
`define TK_REG_HM_DEAD_OFF 16'h1034
`define TK_REG_HM_STUCK 16'h1038
`define TK_REG_HM_CTRL 16'h103C
`define TK_REG_WD_CTRL 16'h1040
`define TK_REG_MODE_CFG_BASE 16'h1100
`define TK_REG_PRESCALE_BASE 16'h1180
`define TK_REG_ENG_BASE 16'h1200
`define TK_REG_CORE_BASE 16'h1280
`define TK_REG_L2_CFG0 16'h1300
`define TK_REG_L2_CFG1 16'h1304
`define TK_REG_TOWER_BASE 16'h1340
`define TK_REG_WD_TIMEOUT_BASE 16'h1380
`define TK_REG_TILE_BASE 16'h1400

// Register fields
`define TK_CTRL_COMMIT 0
`define TK_CTRL_NN_HOLD 1
`define TK_CTRL_IRQ_EN 8
`define TK_STATUS_COMMIT_BUSY 0
`define TK_STATUS_COMMIT_REFUSED 1
`define TK_STATUS_SAFE_MODE 2
`define TK_STATUS_INIT_BUSY 3
`define TK_STATUS_MODE_LSB 4
`define TK_STATUS_FLYWHEEL 6
`define TK_STATUS_NN_HELD 7
`define TK_STATUS_CFG_ECC_ERR 8
`define TK_STATUS_REFUSED_INDEX_LSB 16
`define TK_WCMD_WRITE 0
`define TK_WCMD_READ 1

// Reset values of the configuration set
`define TK_DEF_MODE 2'd0
`define TK_DEF_LATENCY 8'd192
`define TK_DEF_WINDOW 6'd8
`define TK_DEF_ACD_STRETCH 6'd4
`define TK_DEF_TKR_STRETCH 6'd8
`define TK_DEF_CAL_STRETCH 6'd8
`define TK_DEF_AB_WINDOW 4'd4
`define TK_DEF_POLICY 7'h02
`define TK_DEF_TIME_NOMINAL 27'd96000000
`define TK_DEF_TIME_TOLERANCE 24'd4800
`define TK_DEF_HM_WINDOW 16'd4096
`define TK_DEF_HM_HOT_ON 24'd1000
`define TK_DEF_HM_HOT_OFF 24'd500
`define TK_DEF_HM_STUCK 24'd9600
`define TK_DEF_WD_LIMIT 4'd4
`define TK_DEF_WD_WINDOW 24'h100000
`define TK_DEF_WD_TIMEOUT 16'd4096
`define TK_DEF_CORE_THRESHOLD 16'd64
`define TK_DEF_CORE_LEAK 4'd3
`define TK_DEF_CORE_REFRACTORY 4'd2
`define TK_DEF_L2_THRESHOLD 16'd32
`define TK_DEF_GLITCH 4'd2
`define TK_DEF_HOLDOFF 6'd8

`endif
