#ifndef THB_REGS_H
#define THB_REGS_H

#include <stdint.h>

/* register offsets */
#define THB_ID_OFFSET            0x000u
#define THB_CONFIG_OFFSET        0x004u
#define THB_CTRL_OFFSET          0x008u
#define THB_STATUS_OFFSET        0x00Cu
#define THB_INT_STATUS_OFFSET    0x010u
#define THB_INT_ENABLE_OFFSET    0x014u
#define THB_TIM0_OFFSET          0x020u
#define THB_TIM1_OFFSET          0x024u
#define THB_TIM2_OFFSET          0x028u
#define THB_TIM3_OFFSET          0x02Cu
#define THB_TIM4_OFFSET          0x030u
#define THB_TIM5_OFFSET          0x034u
#define THB_TIM6_OFFSET          0x038u
#define THB_MAP0_OFFSET          0x040u
#define THB_MAP1_OFFSET          0x044u
#define THB_MAP2_OFFSET          0x048u
#define THB_MAP3_OFFSET          0x04Cu
#define THB_SCHED0_OFFSET        0x050u
#define THB_SCHED1_OFFSET        0x054u
#define THB_REF_CTRL_OFFSET      0x060u
#define THB_TEMP_RATE_OFFSET     0x064u
#define THB_PD_IDLE_OFFSET       0x070u
#define THB_SR_IDLE_OFFSET       0x074u
#define THB_INIT_RESET_OFFSET    0x080u
#define THB_INIT_DELAY_OFFSET    0x084u
#define THB_MR_EN_OFFSET         0x088u
#define THB_MR_VAL0_OFFSET       0x090u
#define THB_MR_VAL1_OFFSET       0x094u
#define THB_MR_VAL2_OFFSET       0x098u
#define THB_MR_VAL3_OFFSET       0x09Cu
#define THB_MR_VAL_OFFSET(m)     (THB_MR_VAL0_OFFSET + 4u * (m))
#define THB_CE_COUNT_OFFSET      0x0A0u
#define THB_CE_ADDR_OFFSET       0x0A4u
#define THB_UE_COUNT_OFFSET      0x0A8u
#define THB_UE_ADDR_OFFSET       0x0ACu
#define THB_RMW_UE_COUNT_OFFSET  0x0B0u
#define THB_RMW_UE_ADDR_OFFSET   0x0B4u
#define THB_PAR_CA_COUNT_OFFSET  0x0C0u
#define THB_PAR_WD_COUNT_OFFSET  0x0C4u
#define THB_PAR_RD_COUNT_OFFSET  0x0C8u
#define THB_PAR_FIRST_OFFSET     0x0CCu
#define THB_PAR_STAMP_OFFSET     0x0D0u
#define THB_PHY_ERR_OFFSET       0x0E0u

/* reset values of the default build */
#define THB_ID_RESET             0x54480100u
#define THB_CONFIG_RESET         0x080E2010u
#define THB_CTRL_RESET           0x00000008u
#define THB_TIM0_RESET           0x0C0C0610u
#define THB_TIM1_RESET           0x1404281Cu
#define THB_TIM2_RESET           0x0D0E0602u
#define THB_TIM3_RESET           0x05070704u
#define THB_TIM4_RESET           0x01320008u
#define THB_TIM5_RESET           0x0088012Au
#define THB_TIM6_RESET           0x00000CF3u
#define THB_MAP0_RESET           0x00000900u
#define THB_MAP1_RESET           0x04030201u
#define THB_MAP2_RESET           0x08070605u
#define THB_MAP3_RESET           0x00000009u
#define THB_SCHED0_RESET         0x01000000u
#define THB_SCHED1_RESET         0x0018040Cu
#define THB_REF_CTRL_RESET       0x00040800u
#define THB_TEMP_RATE_RESET      0x22222222u
#define THB_PD_IDLE_RESET        0x00000040u
#define THB_SR_IDLE_RESET        0x00001000u
#define THB_INIT_RESET_RESET     0x00014C08u
#define THB_INIT_DELAY_RESET     0x00033E14u

#define THB_FIELD(reg, field, value) \
  (((uint32_t)(value) << THB_##reg##_##field##_SHIFT) & THB_##reg##_##field##_MASK)
#define THB_FIELD_GET(reg, field, word) \
  (((uint32_t)(word) & THB_##reg##_##field##_MASK) >> THB_##reg##_##field##_SHIFT)

/* ID */
#define THB_ID_MINOR_SHIFT       0
#define THB_ID_MINOR_MASK        0x000000FFu
#define THB_ID_MAJOR_SHIFT       8
#define THB_ID_MAJOR_MASK        0x0000FF00u
#define THB_ID_BLOCK_SHIFT       16
#define THB_ID_BLOCK_MASK        0xFFFF0000u

/* CONFIG */
#define THB_CONFIG_BANKS_SHIFT   0
#define THB_CONFIG_BANKS_MASK    0x0000003Fu
#define THB_CONFIG_DEPTH_SHIFT   8
#define THB_CONFIG_DEPTH_MASK    0x00007F00u
#define THB_CONFIG_ROWS_SHIFT    16
#define THB_CONFIG_ROWS_MASK     0x000F0000u
#define THB_CONFIG_IDS_SHIFT     24
#define THB_CONFIG_IDS_MASK      0x1F000000u

/* CTRL */
#define THB_CTRL_ENABLE_SHIFT    0
#define THB_CTRL_ENABLE_MASK     0x00000001u
#define THB_CTRL_INIT_SHIFT      1
#define THB_CTRL_INIT_MASK       0x00000002u
#define THB_CTRL_ECC_EN_SHIFT    2
#define THB_CTRL_ECC_EN_MASK     0x00000004u
#define THB_CTRL_REF_EN_SHIFT    3
#define THB_CTRL_REF_EN_MASK     0x00000008u
#define THB_CTRL_PD_EN_SHIFT     4
#define THB_CTRL_PD_EN_MASK      0x00000010u
#define THB_CTRL_SR_EN_SHIFT     5
#define THB_CTRL_SR_EN_MASK      0x00000020u
#define THB_CTRL_SR_REQ_SHIFT    6
#define THB_CTRL_SR_REQ_MASK     0x00000040u

/* STATUS */
#define THB_STATUS_INIT_DONE_SHIFT  0
#define THB_STATUS_INIT_DONE_MASK   0x00000001u
#define THB_STATUS_SHUTDOWN_SHIFT   1
#define THB_STATUS_SHUTDOWN_MASK    0x00000002u
#define THB_STATUS_SHUT_DONE_SHIFT  2
#define THB_STATUS_SHUT_DONE_MASK   0x00000004u
#define THB_STATUS_POWER_SHIFT      4
#define THB_STATUS_POWER_MASK       0x00000030u
#define THB_STATUS_DEBT0_SHIFT      8
#define THB_STATUS_DEBT0_MASK       0x00001F00u
#define THB_STATUS_DEBT1_SHIFT      16
#define THB_STATUS_DEBT1_MASK       0x001F0000u

#define THB_POWER_ACTIVE            0u
#define THB_POWER_DOWN              1u
#define THB_POWER_SELF_REFRESH      2u

/* debt fields are 5-bit two's complement */
#define THB_DEBT_VALUE(field)       ((int)(((field) ^ 0x10u) & 0x1Fu) - 16)

/* INT_STATUS and INT_ENABLE */
#define THB_INT_INIT_DONE        0x00000001u
#define THB_INT_CE               0x00000002u
#define THB_INT_UE               0x00000004u
#define THB_INT_RMW_UE           0x00000008u
#define THB_INT_PAR_CA           0x00000010u
#define THB_INT_PAR_WD           0x00000020u
#define THB_INT_PAR_RD           0x00000040u
#define THB_INT_PHY_ERR          0x00000080u
#define THB_INT_CATTRIP          0x00000100u
#define THB_INT_ALL              0x000001FFu

/* TIM0 to TIM6, in slots */
#define THB_TIM0_RL_SHIFT        0
#define THB_TIM0_RL_MASK         0x000000FFu
#define THB_TIM0_WL_SHIFT        8
#define THB_TIM0_WL_MASK         0x0000FF00u
#define THB_TIM0_TRCD_SHIFT      16
#define THB_TIM0_TRCD_MASK       0x00FF0000u
#define THB_TIM0_TRP_SHIFT       24
#define THB_TIM0_TRP_MASK        0xFF000000u
#define THB_TIM1_TRAS_SHIFT      0
#define THB_TIM1_TRAS_MASK       0x000000FFu
#define THB_TIM1_TRC_SHIFT       8
#define THB_TIM1_TRC_MASK        0x0000FF00u
#define THB_TIM1_TRRD_SHIFT      16
#define THB_TIM1_TRRD_MASK       0x00FF0000u
#define THB_TIM1_TFAW_SHIFT      24
#define THB_TIM1_TFAW_MASK       0xFF000000u
#define THB_TIM2_TCCD_SHIFT      0
#define THB_TIM2_TCCD_MASK       0x000000FFu
#define THB_TIM2_TWTR_SHIFT      8
#define THB_TIM2_TWTR_MASK       0x0000FF00u
#define THB_TIM2_TRTW_SHIFT      16
#define THB_TIM2_TRTW_MASK       0x00FF0000u
#define THB_TIM2_TWR_SHIFT       24
#define THB_TIM2_TWR_MASK        0xFF000000u
#define THB_TIM3_TRTP_SHIFT      0
#define THB_TIM3_TRTP_MASK       0x000000FFu
#define THB_TIM3_TRREFD_SHIFT    8
#define THB_TIM3_TRREFD_MASK     0x0000FF00u
#define THB_TIM3_TXP_SHIFT       16
#define THB_TIM3_TXP_MASK        0x00FF0000u
#define THB_TIM3_TCKE_SHIFT      24
#define THB_TIM3_TCKE_MASK       0xFF000000u
#define THB_TIM4_TMRD_SHIFT      0
#define THB_TIM4_TMRD_MASK       0x000000FFu
#define THB_TIM4_TXS_SHIFT       16
#define THB_TIM4_TXS_MASK        0x03FF0000u
#define THB_TIM5_TRFC_SHIFT      0
#define THB_TIM5_TRFC_MASK       0x000003FFu
#define THB_TIM5_TRFCSB_SHIFT    16
#define THB_TIM5_TRFCSB_MASK     0x03FF0000u
#define THB_TIM6_TREFI_SHIFT     0
#define THB_TIM6_TREFI_MASK      0x0000FFFFu

/* MAP0 to MAP3, each select a line address bit 0 to 25 */
#define THB_MAP0_PC_BIT_SHIFT    0
#define THB_MAP0_PC_BIT_MASK     0x0000001Fu
#define THB_MAP0_ROW_BASE_SHIFT  8
#define THB_MAP0_ROW_BASE_MASK   0x00001F00u
#define THB_MAP0_HASH_EN_SHIFT   16
#define THB_MAP0_HASH_EN_MASK    0x00010000u
#define THB_MAP0_HASH_BASE_SHIFT 20
#define THB_MAP0_HASH_BASE_MASK  0x00F00000u
#define THB_MAP1_COL_BIT_SHIFT(k)   (8 * (k))
#define THB_MAP1_COL_BIT_MASK(k)    (0x1Fu << THB_MAP1_COL_BIT_SHIFT(k))
#define THB_MAP2_BANK_BIT_SHIFT(k)  (8 * (k))
#define THB_MAP2_BANK_BIT_MASK(k)   (0x1Fu << THB_MAP2_BANK_BIT_SHIFT(k))
#define THB_MAP3_BANK_BIT4_SHIFT    0
#define THB_MAP3_BANK_BIT4_MASK     0x0000001Fu

/* SCHED0 and SCHED1 */
#define THB_SCHED0_PAGE_SHIFT    0
#define THB_SCHED0_PAGE_MASK     0x00000003u
#define THB_SCHED0_AGE_CAP_SHIFT 16
#define THB_SCHED0_AGE_CAP_MASK  0xFFFF0000u
#define THB_SCHED1_WR_HIGH_SHIFT  0
#define THB_SCHED1_WR_HIGH_MASK   0x0000007Fu
#define THB_SCHED1_WR_LOW_SHIFT   8
#define THB_SCHED1_WR_LOW_MASK    0x00007F00u
#define THB_SCHED1_WDB_HIGH_SHIFT 16
#define THB_SCHED1_WDB_HIGH_MASK  0x003F0000u

#define THB_PAGE_OPEN            0u
#define THB_PAGE_CLOSED          1u
#define THB_PAGE_ADAPTIVE        2u

/* REF_CTRL and TEMP_RATE */
#define THB_REF_CTRL_PER_BANK_SHIFT  0
#define THB_REF_CTRL_PER_BANK_MASK   0x00000001u
#define THB_REF_CTRL_POSTPONE_SHIFT  8
#define THB_REF_CTRL_POSTPONE_MASK   0x00000F00u
#define THB_REF_CTRL_PULL_IN_SHIFT   16
#define THB_REF_CTRL_PULL_IN_MASK    0x000F0000u
#define THB_TEMP_RATE_SHIFT(k)       (4 * (k))
#define THB_TEMP_RATE_MASK(k)        (0x7u << THB_TEMP_RATE_SHIFT(k))

#define THB_RATE_QUARTER         0u
#define THB_RATE_HALF            1u
#define THB_RATE_NORMAL          2u
#define THB_RATE_DOUBLE          3u
#define THB_RATE_QUAD            4u

/* PD_IDLE and SR_IDLE, in cycles */
#define THB_PD_IDLE_MASK         0x0000FFFFu
#define THB_SR_IDLE_MASK         0x00FFFFFFu

/* init sequence */
#define THB_INIT_RESET_MASK      0x00FFFFFFu
#define THB_INIT_DELAY_MASK      0x00FFFFFFu
#define THB_MR_EN_MASK           0x0000FFFFu
#define THB_MR_VAL_SHIFT(n)      (8 * ((n) % 4))
#define THB_MR_VAL_MASK(n)       (0xFFu << THB_MR_VAL_SHIFT(n))
#define THB_MR_VAL_REG(n)        THB_MR_VAL_OFFSET((n) / 4)

/* logs, every count saturates */
#define THB_COUNT_MASK           0x0000FFFFu
#define THB_ADDR_CODEWORD_SHIFT  0
#define THB_ADDR_CODEWORD_MASK   0x00000003u
#define THB_ADDR_COL_SHIFT       2
#define THB_ADDR_COL_MASK        0x0000007Cu
#define THB_ADDR_ROW_SHIFT       7
#define THB_ADDR_ROW_MASK        0x003FFF80u
#define THB_ADDR_BANK_SHIFT      22
#define THB_ADDR_BANK_MASK       0x07C00000u
#define THB_ADDR_PC_SHIFT        27
#define THB_ADDR_PC_MASK         0x08000000u
#define THB_PAR_FIRST_VALID_SHIFT 0
#define THB_PAR_FIRST_VALID_MASK  0x00000001u
#define THB_PAR_FIRST_KIND_SHIFT  4
#define THB_PAR_FIRST_KIND_MASK   0x00000030u
#define THB_PAR_FIRST_PC_SHIFT    8
#define THB_PAR_FIRST_PC_MASK     0x00000300u
#define THB_PAR_KIND_CA          1u
#define THB_PAR_KIND_WD          2u
#define THB_PAR_KIND_RD          3u
#define THB_PHY_ERR_COUNT_SHIFT  0
#define THB_PHY_ERR_COUNT_MASK   0x0000FFFFu
#define THB_PHY_ERR_PC_SHIFT     16
#define THB_PHY_ERR_PC_MASK      0x00030000u

#endif
