/* Tiaki-TRG register map */

#ifndef TK_REGS_H
#define TK_REGS_H

#include <stdint.h>

/* Identification */
#define TK_ID_VALUE 0x544B5452u
#define TK_VERSION_VALUE 0x00010000u

/* Control and status */
#define TK_REG_ID 0x0000u
#define TK_REG_VERSION 0x0004u
#define TK_REG_CTRL 0x0008u
#define TK_REG_STATUS 0x000Cu
#define TK_REG_COMMIT_TIME 0x0010u
#define TK_REG_CFG_CRC 0x0014u
#define TK_REG_COMMIT_COUNT 0x0018u
#define TK_REG_CFG_ECC 0x001Cu
#define TK_REG_CNT_SNAP 0x0020u
#define TK_REG_SHADOW_SCRUB 0x0024u

#define TK_CTRL_COMMIT 0
#define TK_CTRL_NN_HOLD 1
#define TK_CTRL_IRQ_EN 8
#define TK_STATUS_COMMIT_BUSY 0
#define TK_STATUS_COMMIT_REFUSED 1
#define TK_STATUS_SAFE_MODE 2
#define TK_STATUS_INIT_BUSY 3
#define TK_STATUS_MODE_LSB 4
#define TK_STATUS_FLYWHEEL 6
#define TK_STATUS_NN_HELD 7
#define TK_STATUS_CFG_ECC_ERR 8
#define TK_STATUS_REFUSED_INDEX_LSB 16

/* Counters */
#define TK_REG_EVENT_NUMBER 0x0100u
#define TK_REG_ELAPSED_LO 0x0104u
#define TK_REG_ELAPSED_HI 0x0108u
#define TK_REG_LIVE_LO 0x010Cu
#define TK_REG_LIVE_HI 0x0110u
#define TK_REG_DEAD_LO 0x0114u
#define TK_REG_DEAD_HI 0x0118u
#define TK_REG_TIME_LO 0x011Cu
#define TK_REG_TIME_HI 0x0120u
#define TK_REG_CLASS_BASE 0x0124u
#define TK_REG_SPIKE_OVERFLOW 0x0138u
#define TK_REG_PPS_STATUS 0x013Cu
#define TK_REG_TMR_MISMATCH 0x0140u
#define TK_REG_ENG_FIRED_BASE 0x0200u
#define TK_REG_ENG_PASSED_BASE 0x0240u
#define TK_REG_PRESC_COUNT_BASE 0x0280u

#define TK_CLASS_ACCEPTED 0
#define TK_CLASS_NO_ENGINE 1
#define TK_CLASS_PRESCALED 2
#define TK_CLASS_DEAD 3
#define TK_CLASS_POLICY 4
#define TK_REG_CLASS(c) (TK_REG_CLASS_BASE + 4u * (uint32_t)(c))
#define TK_REG_ENG_FIRED(e) (TK_REG_ENG_FIRED_BASE + 4u * (uint32_t)(e))
#define TK_REG_ENG_PASSED(e) (TK_REG_ENG_PASSED_BASE + 4u * (uint32_t)(e))
#define TK_REG_PRESC_COUNT(e) (TK_REG_PRESC_COUNT_BASE + 4u * (uint32_t)(e))

/* Link status */
#define TK_REG_LINK_BASE 0x0400u
#define TK_REG_LINK_STRIDE 16
#define TK_REG_LINK_STATE 0
#define TK_REG_LINK_CRC_SYNC 4
#define TK_REG_LINK_SEQ 8
#define TK_REG_LINK_LOCK_LOSS 12
#define TK_REG_LINK(t, r) (TK_REG_LINK_BASE + TK_REG_LINK_STRIDE * (uint32_t)(t) + (uint32_t)(r))

/* Fault log and mask log */
#define TK_REG_FAULT_STATUS 0x0500u
#define TK_REG_FAULT_HEAD 0x0504u
#define TK_REG_FAULT_TIME_LO 0x0508u
#define TK_REG_FAULT_TIME_HI 0x050Cu
#define TK_REG_FAULT_POP 0x0510u
#define TK_REG_WD_RESETS 0x0514u
#define TK_REG_QUEUE_ECC_COUNT 0x0518u
#define TK_REG_RATE_ECC_COUNT 0x051Cu
#define TK_REG_FLIGHT_ECC_COUNT 0x0520u
#define TK_REG_FAULT_ECC_COUNT 0x0524u
#define TK_REG_MASKLOG_ECC_COUNT 0x0528u
#define TK_REG_UPSET_COUNT_BASE 0x0540u
#define TK_GROUP_FAULT 11
#define TK_REG_UPSET_COUNT(g) (TK_REG_UPSET_COUNT_BASE + 4u * (uint32_t)(g))
#define TK_REG_MASKLOG_STATUS 0x0600u
#define TK_REG_MASKLOG_HEAD 0x0604u
#define TK_REG_MASKLOG_TIME_LO 0x0608u
#define TK_REG_MASKLOG_TIME_HI 0x060Cu
#define TK_REG_MASKLOG_POP 0x0610u
#define TK_LOG_HEAD_UNCORR 30

#define TK_N_UNITS 11
#define TK_UNIT_COND 0
#define TK_UNIT_LINK 1
#define TK_UNIT_HEALTH 2
#define TK_UNIT_COINC 3
#define TK_UNIT_SPIKE 4
#define TK_UNIT_L1 5
#define TK_UNIT_L2 6
#define TK_UNIT_TRIGGER 7
#define TK_UNIT_CFG 8
#define TK_UNIT_EVT_OUT 9
#define TK_UNIT_COUNT 10
#define TK_UNIT_NONE 15
#define TK_CAUSE_WATCHDOG 1
#define TK_CAUSE_CFG_ECC 2
#define TK_CAUSE_CFG_CRC 3
#define TK_CAUSE_WEIGHT_ECC 4
#define TK_CAUSE_SAFE_MODE 5
#define TK_CAUSE_FLIGHT_ECC 6

/* Neural weights */
#define TK_REG_NN_WADDR 0x0700u
#define TK_REG_NN_WDATA_LO 0x0704u
#define TK_REG_NN_WDATA_HI 0x0708u
#define TK_REG_NN_WCMD 0x070Cu
#define TK_REG_NN_RDATA_LO 0x0710u
#define TK_REG_NN_RDATA_HI 0x0714u
#define TK_REG_NN_WSTATUS 0x0718u
#define TK_REG_NN_ECC_COUNT 0x071Cu
#define TK_REG_NN_INVALID 0x0720u
#define TK_WCMD_WRITE 0
#define TK_WCMD_READ 1

/* Health status */
#define TK_REG_HM_STATUS_BASE 0x0800u
#define TK_REG_HM_STATUS(r) (TK_REG_HM_STATUS_BASE + 4u * (uint32_t)(r))

/* Shadow configuration set */
#define TK_CFG_BASE 0x1000u
#define TK_CFG_WORDS 448
#define TK_REG_MODE 0x1000u
#define TK_REG_LATENCY 0x1004u
#define TK_REG_WINDOWS 0x1008u
#define TK_REG_MERGE 0x100Cu
#define TK_REG_POLICY 0x1010u
#define TK_REG_CAL_PERIOD 0x1014u
#define TK_REG_PATTERN_MASK 0x1018u
#define TK_REG_TIME_NOMINAL 0x101Cu
#define TK_REG_TIME_TOLERANCE 0x1020u
#define TK_REG_HM_WINDOW 0x1024u
#define TK_REG_HM_HOT_ON 0x1028u
#define TK_REG_HM_HOT_OFF 0x102Cu
#define TK_REG_HM_DEAD_ON 0x1030u
#define TK_REG_HM_DEAD_OFF 0x1034u
#define TK_REG_HM_STUCK 0x1038u
#define TK_REG_HM_CTRL 0x103Cu
#define TK_REG_WD_CTRL 0x1040u
#define TK_REG_MODE_CFG_BASE 0x1100u
#define TK_REG_PRESCALE_BASE 0x1180u
#define TK_REG_ENG_BASE 0x1200u
#define TK_REG_CORE_BASE 0x1280u
#define TK_REG_L2_CFG0 0x1300u
#define TK_REG_L2_CFG1 0x1304u
#define TK_REG_TOWER_BASE 0x1340u
#define TK_REG_WD_TIMEOUT_BASE 0x1380u
#define TK_REG_TILE_BASE 0x1400u

#define TK_REG_MODE_CFG0(m) (TK_REG_MODE_CFG_BASE + 8u * (uint32_t)(m))
#define TK_REG_MODE_CFG1(m) (TK_REG_MODE_CFG_BASE + 8u * (uint32_t)(m) + 4u)
#define TK_REG_PRESCALE(m, j) (TK_REG_PRESCALE_BASE + 32u * (uint32_t)(m) + 4u * (uint32_t)(j))
#define TK_REG_ENG_REQUIRE(e) (TK_REG_ENG_BASE + 8u * (uint32_t)(e))
#define TK_REG_ENG_FORBID(e) (TK_REG_ENG_BASE + 8u * (uint32_t)(e) + 4u)
#define TK_REG_CORE_CFG0(c) (TK_REG_CORE_BASE + 8u * (uint32_t)(c))
#define TK_REG_CORE_CFG1(c) (TK_REG_CORE_BASE + 8u * (uint32_t)(c) + 4u)
#define TK_REG_TOWER_CFG(t) (TK_REG_TOWER_BASE + 4u * (uint32_t)(t))
#define TK_REG_WD_TIMEOUT(u) (TK_REG_WD_TIMEOUT_BASE + 4u * (uint32_t)(u))
#define TK_REG_TILE_RO(t) (TK_REG_TILE_BASE + 8u * (uint32_t)(t))
#define TK_REG_TILE_MAP(t) (TK_REG_TILE_BASE + 8u * (uint32_t)(t) + 4u)

/* Modes, openers, overrides */
#define TK_MODE_SCIENCE 0
#define TK_MODE_CALIB 1
#define TK_MODE_HIGH_RATE 2
#define TK_MODE_BURST 3
#define TK_OPEN_TRACK 0
#define TK_OPEN_CAL_LOW 1
#define TK_OPEN_CAL_HIGH 2
#define TK_OPEN_TILE 3
#define TK_OPEN_PERIODIC 4
#define TK_OPEN_PATTERN 5
#define TK_OVR_AUTO 0
#define TK_OVR_FORCE_ON 1
#define TK_OVR_FORCE_OFF 2

/* Condition summary bits */
#define TK_SUM_TRACK 0
#define TK_SUM_TRACK_VETOED 1
#define TK_SUM_TRACK_CLEAR 2
#define TK_SUM_CAL_LOW 3
#define TK_SUM_CAL_HIGH 4
#define TK_SUM_TILE 5
#define TK_SUM_PERIODIC 6
#define TK_SUM_PATTERN 7
#define TK_SUM_UNKNOWN_TOWER 8
#define TK_SUM_UNKNOWN_VETO 9
#define TK_SUM_FLYWHEEL 10
#define TK_SUM_SPIKE_OVERFLOW 11
#define TK_SUM_WEIGHT_UNCORR 12
#define TK_SUM_CORE_INVALID 13
#define TK_SUM_NEURAL_HELD 14
#define TK_SUM_FLAG_BASE 8
#define TK_COND_NEURAL_BASE 16

/* Trigger message */
#define TK_MSG_WORDS 8
#define TK_MSG_MARK 0xE5u
#define TK_MSG_VERSION 0x1u
#define TK_MSG_HDR_MARK_LSB 24
#define TK_MSG_HDR_VERSION_LSB 20
#define TK_MSG_HDR_WORDS_LSB 8
#define TK_MSG_HDR_RETRY 1
#define TK_MSG_ABORT_XOR 0xFFFFFFFFu
#define TK_MSG_W_HEADER 0
#define TK_MSG_W_EVENT 1
#define TK_MSG_W_TIME_HI 2
#define TK_MSG_W_TIME_LO 3
#define TK_MSG_W_ENGINES 4
#define TK_MSG_W_NEURAL 5
#define TK_MSG_W_CONFIG 6
#define TK_MSG_W_CRC 7
#define TK_MSG_CFG_UNCORR 31

#endif
