#ifndef SDM_REGS_H
#define SDM_REGS_H

/* Register map of the Sinhalite-DEMOD demodulator, byte offsets from its APB base. */

#include <stdint.h>

#define SDM_NUM_CH 32u

/* Global registers */
#define SDM_ID                0x000u
#define SDM_CTRL              0x004u
#define SDM_CH_ACTIVE         0x008u
#define SDM_APPLY             0x00Cu
#define SDM_APPLY_PENDING     0x010u
#define SDM_IRQ_SUMMARY       0x014u
#define SDM_IRQ_CH_EN         0x018u
#define SDM_IRQ_EVENT_EN      0x01Cu
#define SDM_PARITY_INJECT     0x020u
#define SDM_STATS_WINDOW      0x024u
#define SDM_TIMING_LOOP       0x028u
#define SDM_EQ_STEP           0x02Cu
#define SDM_EQ_DIVERGE        0x030u
#define SDM_AGC_LOOP          0x034u
#define SDM_HIT_DETECT        0x038u
#define SDM_AGC_TRACK         0x03Cu
#define SDM_PROFILE(n)        (0x040u + 4u * (n))
#define SDM_EQ_ANCHOR         0x050u
#define SDM_LEVEL_STEP        0x054u
#define SDM_EQ_PHASE          0x058u

/* Per-channel blocks */
#define SDM_STICKY(ch)        (0x100u + 4u * (ch))
#define SDM_CH_STRIDE         0x40u
#define SDM_CH_CFG(ch, word)  (0x400u + SDM_CH_STRIDE * (ch) + (word))
#define SDM_CH_STATUS(ch, word) (0xC00u + SDM_CH_STRIDE * (ch) + (word))

/* Configuration words */
#define SDM_CFG_CFG           0x00u
#define SDM_CFG_NCO_INC       0x04u
#define SDM_CFG_TAU           0x08u
#define SDM_CFG_RING_W        0x0Cu
#define SDM_CFG_MER_THR       0x10u
#define SDM_CFG_DWELL         0x14u
#define SDM_CFG_TIMEOUT       0x18u
#define SDM_CFG_FREQ_STEP     0x1Cu
#define SDM_CFG_FREQ_WINDOW   0x20u
#define SDM_CFG_FREQ_LIMIT    0x24u
#define SDM_CFG_SCURVE_PHASE  0x28u
#define SDM_CFG_LOS           0x2Cu
#define SDM_CFG_OCC           0x30u

/* Status words */
#define SDM_STAT_STATE        0x00u
#define SDM_STAT_MER          0x04u
#define SDM_STAT_COARSE_FREQ  0x08u
#define SDM_STAT_LOOP_FREQ    0x0Cu
#define SDM_STAT_DET_SYMBOLS  0x10u
#define SDM_STAT_DET_ACTIVE   0x14u
#define SDM_STAT_DET_SUM      0x18u
#define SDM_STAT_DET_SUMSQ_LO 0x1Cu
#define SDM_STAT_DET_SUMSQ_HI 0x20u
#define SDM_STAT_SLIPS        0x24u
#define SDM_STAT_RELOCKS      0x28u
#define SDM_STAT_OCCUPANCY    0x2Cu

/* Fields */
#define SDM_APPLY_CH_LSB        0
#define SDM_APPLY_RESTART_BIT   8
#define SDM_INJECT_CH_LSB       0
#define SDM_INJECT_RAM_LSB      8
#define SDM_INJECT_ARM_BIT      16
#define SDM_CFG_ENABLE_BIT      0
#define SDM_CFG_MOD_LSB         1
#define SDM_CFG_RATE_PLAN_LSB   4
#define SDM_CFG_PROFILE_LSB     6
#define SDM_CFG_ACQ_DET_LSB     8
#define SDM_CFG_SCURVE_BIT      10
#define SDM_CFG_SCURVE_DET_LSB  11
#define SDM_EQ_ANCHOR_SHIFT_LSB 0
#define SDM_EQ_ANCHOR_SPIKE_BIT 8
#define SDM_EQ_PHASE_GATED_LSB  0
#define SDM_EQ_PHASE_DWELL_LSB  12
#define SDM_EQ_PHASE_FINE_LSB   24
#define SDM_EQ_PHASE_MMA_LSB    28

/* Sticky event bits */
#define SDM_EVT_LOCK            0
#define SDM_EVT_LOSS_OF_LOCK    1
#define SDM_EVT_FALSE_LOCK      2
#define SDM_EVT_PHASE_HIT       3
#define SDM_EVT_LOS             4
#define SDM_EVT_OVERFLOW        5
#define SDM_EVT_ALIAS           6
#define SDM_EVT_STARVATION      7
#define SDM_EVT_DIVERGENCE      8
#define SDM_EVT_RUNAWAY         9
#define SDM_EVT_SAMPLE_PARITY   10
#define SDM_EVT_SYMBOL_PARITY   11
#define SDM_EVT_RESTART         12
#define SDM_EVT_CYCLE_SLIP      13
#define SDM_EVT_QUAD_JUMP       14
#define SDM_EVT_LEVEL_STEP      15

/* Reset values */
#define SDM_ID_VALUE            0x5D4D0100u
#define SDM_STATS_WINDOW_RESET  0x00001000u
#define SDM_TIMING_LOOP_RESET   0x02585026u
#define SDM_EQ_STEP_RESET       0x7000C008u
#define SDM_EQ_DIVERGE_RESET    0x01004000u
#define SDM_AGC_LOOP_RESET      0x0004CEEEu
#define SDM_AGC_TRACK_RESET     0x00000000u
#define SDM_HIT_DETECT_RESET    0x00022034u
#define SDM_PROFILE_RESET       0x16430861u
#define SDM_PROFILE1_RESET      0x16440C81u
#define SDM_EQ_ANCHOR_RESET     0x00000000u
#define SDM_LEVEL_STEP_RESET    0x00026680u
#define SDM_EQ_PHASE_RESET      0x00000000u
#define SDM_MER_THR_RESET       0x00000000u
#define SDM_DWELL_RESET         0x10000400u
#define SDM_TIMEOUT_RESET       0x92009C40u
#define SDM_FREQ_STEP_RESET     0x04000000u
#define SDM_FREQ_WINDOW_RESET   0x08000000u
#define SDM_FREQ_LIMIT_RESET    0x0000199Au
#define SDM_LOS_RESET           0x00100000u
#define SDM_OCC_RESET           0x00000010u

/* MER_THR fields taken for a field of 0, by modulation */
#define SDM_MER_THR_QPSK        0x04000700u
#define SDM_MER_THR_QAM16       0x0A000D00u
#define SDM_MER_THR_QAM32       0x0D001000u
#define SDM_MER_THR_QAM64       0x10001300u
#define SDM_MER_THR_QAM128      0x13001600u
#define SDM_MER_THR_QAM256      0x16001900u
#define SDM_MER_THR_QAM512      0x19001C00u
#define SDM_MER_THR_QAM1024     0x1C001F00u

#endif
