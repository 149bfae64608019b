#ifndef RN_CLUSTER_REGS_H
#define RN_CLUSTER_REGS_H

/* Register offsets */
#define RN_ID_OFFSET          0x000u
#define RN_CTRL_OFFSET        0x004u
#define RN_STATUS_OFFSET      0x008u
#define RN_CNT_CORR_OFFSET    0x00Cu
#define RN_CNT_UNCORR_OFFSET  0x010u
#define RN_CNT_PARITY_OFFSET  0x014u
#define RN_LOG_CLEAR_OFFSET   0x018u
#define RN_LOG_INFO_OFFSET    0x01Cu
#define RN_LOG_DATA_OFFSET    0x020u
#define RN_CNT_FP_CORR_OFFSET   0x024u
#define RN_CNT_FP_UNCORR_OFFSET 0x028u

/* ID */
#define RN_ID_VALUE           0x524E0101u
#define RN_ID_BLOCK_SHIFT              16u
#define RN_ID_BLOCK_MASK               0xFFFF0000u
#define RN_ID_MAJOR_SHIFT              8u
#define RN_ID_MAJOR_MASK               0x0000FF00u
#define RN_ID_MINOR_SHIFT              0u
#define RN_ID_MINOR_MASK               0x000000FFu
#define RN_ID_BLOCK_VALUE              0x524Eu
#define RN_ID_MAJOR_VALUE              1u
#define RN_ID_MINOR_VALUE              1u

/* CTRL */
#define RN_CTRL_IE_ECC_SINGLE_SHIFT    0u
#define RN_CTRL_IE_ECC_SINGLE_MASK     0x00000001u
#define RN_CTRL_IE_ECC_DOUBLE_SHIFT    1u
#define RN_CTRL_IE_ECC_DOUBLE_MASK     0x00000002u
#define RN_CTRL_IE_PARITY_SHIFT        2u
#define RN_CTRL_IE_PARITY_MASK         0x00000004u
#define RN_CTRL_IE_SCRUB_DOUBLE_SHIFT  3u
#define RN_CTRL_IE_SCRUB_DOUBLE_MASK   0x00000008u
#define RN_CTRL_RESERVE_SHIFT          8u
#define RN_CTRL_RESERVE_MASK           0x00001F00u

/* STATUS, write 1 to clear */
#define RN_STATUS_ECC_SINGLE_SHIFT     0u
#define RN_STATUS_ECC_SINGLE_MASK      0x00000001u
#define RN_STATUS_ECC_DOUBLE_SHIFT     1u
#define RN_STATUS_ECC_DOUBLE_MASK      0x00000002u
#define RN_STATUS_PARITY_SHIFT         2u
#define RN_STATUS_PARITY_MASK          0x00000004u
#define RN_STATUS_SCRUB_DOUBLE_SHIFT   3u
#define RN_STATUS_SCRUB_DOUBLE_MASK    0x00000008u
#define RN_STATUS_LOGGED_SHIFT         8u
#define RN_STATUS_LOGGED_MASK          0x00000100u

/* CNT_CORR, CNT_UNCORR, CNT_PARITY, CNT_FP_CORR, CNT_FP_UNCORR; any write clears */
#define RN_CNT_COUNT_SHIFT             0u
#define RN_CNT_COUNT_MASK              0x0000FFFFu

/* LOG_CLEAR */
#define RN_LOG_CLEAR_CLEAR_SHIFT       0u
#define RN_LOG_CLEAR_CLEAR_MASK        0x00000001u

/* LOG_INFO */
#define RN_LOG_INFO_KIND_SHIFT         0u
#define RN_LOG_INFO_KIND_MASK          0x00000007u
#define RN_LOG_INFO_PORT_SHIFT         4u
#define RN_LOG_INFO_PORT_MASK          0x000000F0u
#define RN_LOG_INFO_ENTRY_SHIFT        8u
#define RN_LOG_INFO_ENTRY_MASK         0x00001F00u
#define RN_LOG_INFO_ROB_IDX_SHIFT      16u
#define RN_LOG_INFO_ROB_IDX_MASK       0x00FF0000u
#define RN_LOG_INFO_THREAD_SHIFT       24u
#define RN_LOG_INFO_THREAD_MASK        0x01000000u
#define RN_LOG_INFO_VALID_SHIFT        31u
#define RN_LOG_INFO_VALID_MASK         0x80000000u

/* LOG_INFO.KIND values */
#define RN_KIND_ECC_SINGLE             1u
#define RN_KIND_ECC_DOUBLE             2u
#define RN_KIND_PARITY                 3u
#define RN_KIND_SCRUB_DOUBLE           4u

/* LOG_DATA */
#define RN_LOG_DATA_REG_SHIFT          0u
#define RN_LOG_DATA_REG_MASK           0x000000FFu
#define RN_LOG_DATA_SYNDROME_SHIFT     8u
#define RN_LOG_DATA_SYNDROME_MASK      0x0000FF00u
#define RN_LOG_DATA_FP_SHIFT           16u
#define RN_LOG_DATA_FP_MASK            0x00010000u

#endif
