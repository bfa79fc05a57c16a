#ifndef WH_IFU_REGS_H
#define WH_IFU_REGS_H

/* Identification */
#define WH_IFU_ID                     0x000u
#define WH_IFU_ID_VALUE               0x57480100u
#define WH_IFU_BUILD                  0x004u
#define WH_IFU_BUILD_FETCH_BYTES_SHIFT 0u
#define WH_IFU_BUILD_FETCH_BYTES_MASK  0x000000ffu
#define WH_IFU_BUILD_DECODE_W_SHIFT    8u
#define WH_IFU_BUILD_DECODE_W_MASK     0x00000f00u
#define WH_IFU_BUILD_DELIVER_W_SHIFT   12u
#define WH_IFU_BUILD_DELIVER_W_MASK    0x0000f000u
#define WH_IFU_BUILD_PF_CAP_MAX_SHIFT  16u
#define WH_IFU_BUILD_PF_CAP_MAX_MASK   0x00ff0000u

/* Enables */
#define WH_IFU_CTRL                   0x010u
#define WH_IFU_CTRL_UC_EN             (1u << 0)
#define WH_IFU_CTRL_CGP_EN            (1u << 1)
#define WH_IFU_CTRL_FTQ_PF_EN         (1u << 2)
#define WH_IFU_CTRL_TAGE_EN           (1u << 3)
#define WH_IFU_CTRL_ITTAGE_EN         (1u << 4)
#define WH_IFU_CTRL_PARITY_EN         (1u << 5)
#define WH_IFU_CTRL_WD_EN             (1u << 6)
#define WH_IFU_CTRL_IRQ_EN            (1u << 7)
#define WH_IFU_CTRL_RAS_EN            (1u << 8)
#define WH_IFU_CTRL_RESET             0x000001ffu

/* Settings */
#define WH_IFU_WD_LIMIT               0x014u
#define WH_IFU_WD_LIMIT_MASK          0x0000ffffu
#define WH_IFU_WD_LIMIT_RESET         1024u
#define WH_IFU_UC_ENTER               0x018u
#define WH_IFU_UC_ENTER_MASK          0x0000000fu
#define WH_IFU_UC_ENTER_RESET         4u
#define WH_IFU_PF_CAP                 0x01cu
#define WH_IFU_PF_CAP_MASK            0x000000ffu
#define WH_IFU_THR_WINDOW             0x020u
#define WH_IFU_THR_WINDOW_MASK        0x0000ffffu
#define WH_IFU_THR_WINDOW_RESET       256u
#define WH_IFU_THR_LEVEL              0x024u
#define WH_IFU_THR_LEVEL_LO_SHIFT     0u
#define WH_IFU_THR_LEVEL_LO_MASK      0x0000ffffu
#define WH_IFU_THR_LEVEL_HI_SHIFT     16u
#define WH_IFU_THR_LEVEL_HI_MASK      0xffff0000u
#define WH_IFU_THR_LEVEL_LO_RESET     64u
#define WH_IFU_THR_LEVEL_HI_RESET     192u
#define WH_IFU_CGP_LOOKAHEAD          0x028u
#define WH_IFU_CGP_LOOKAHEAD_MASK     0x0000001fu
#define WH_IFU_CGP_LOOKAHEAD_RESET    16u

/* Error log */
#define WH_IFU_ERR_RECORDS            4u
#define WH_IFU_ERR_STATUS             0x040u
#define WH_IFU_ERR_STATUS_HELD_SHIFT  0u
#define WH_IFU_ERR_STATUS_HELD_MASK   0x00000007u
#define WH_IFU_ERR_STATUS_OVERFLOW    (1u << 8)
#define WH_IFU_ERR_CMD                0x044u
#define WH_IFU_ERR_CMD_POP            (1u << 0)
#define WH_IFU_ERR_CMD_CLEAR          (1u << 1)
#define WH_IFU_ERR_DROPPED            0x048u
#define WH_IFU_ERR_INFO               0x050u
#define WH_IFU_ERR_INFO_KIND_SHIFT    0u
#define WH_IFU_ERR_INFO_KIND_MASK     0x0000000fu
#define WH_IFU_ERR_INFO_REPEATS_SHIFT 16u
#define WH_IFU_ERR_INFO_REPEATS_MASK  0xffff0000u
#define WH_IFU_ERR_ADDR_LO            0x054u
#define WH_IFU_ERR_ADDR_HI            0x058u
#define WH_IFU_ERR_ADDR_HI_MASK       0x0000ffffu

/* Record kinds */
#define WH_IFU_ERR_KIND_NONE            0u
#define WH_IFU_ERR_KIND_IC_TAG_PARITY   1u
#define WH_IFU_ERR_KIND_IC_DATA_PARITY  2u
#define WH_IFU_ERR_KIND_UC_PARITY       3u
#define WH_IFU_ERR_KIND_DEMAND_BUS      4u
#define WH_IFU_ERR_KIND_PREFETCH_BUS    5u
#define WH_IFU_ERR_KIND_SHADOW_MISMATCH 6u
#define WH_IFU_ERR_KIND_WATCHDOG        7u

/* Event counters, 48 bits; read the low word first */
#define WH_IFU_CNT_CLEAR              0x080u
#define WH_IFU_CNT_BASE               0x100u
#define WH_IFU_CNT_LO(n)              (WH_IFU_CNT_BASE + 8u * (n))
#define WH_IFU_CNT_HI(n)              (WH_IFU_CNT_BASE + 8u * (n) + 4u)
#define WH_IFU_CNT_HI_MASK            0x0000ffffu
#define WH_IFU_CNT_COUNT              12u

#define WH_IFU_CNT_BLOCKS             0u
#define WH_IFU_CNT_UOPS_IC            1u
#define WH_IFU_CNT_UOPS_UC            2u
#define WH_IFU_CNT_DEMAND_MISSES      3u
#define WH_IFU_CNT_PF_ISSUED          4u
#define WH_IFU_CNT_PF_USED            5u
#define WH_IFU_CNT_PF_DROPPED         6u
#define WH_IFU_CNT_MISPREDICTS        7u
#define WH_IFU_CNT_SHADOW_MISMATCHES  8u
#define WH_IFU_CNT_WATCHDOG           9u
#define WH_IFU_CNT_CGP_ISSUED         10u
#define WH_IFU_CNT_CGP_USED           11u
#define WH_IFU_CNT_CLEAR_ALL          0x00000fffu

#endif
