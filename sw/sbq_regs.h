/* =============================================================================
 * sbq_regs.h : Sandbag-QEC register offsets and fields
 * =============================================================================
 */

#ifndef SBQ_REGS_H
#define SBQ_REGS_H

/* Byte offsets from the block base; every register is 32 bits. Reset values
 * that depend on the build take its D_MAX or NUM_ENGINES as an argument. */

/* ===========================================================================
 * ID : read only
 * =========================================================================== */
#define SBQ_ID_OFFSET                 0x000u
#define SBQ_ID_RESET                  0x53425101u

/* ===========================================================================
 * BUILD : read only, the build parameters
 * =========================================================================== */
#define SBQ_BUILD_OFFSET              0x004u
#define SBQ_BUILD_D_MAX_SHIFT         0u
#define SBQ_BUILD_D_MAX_MASK          0x0000001Fu
#define SBQ_BUILD_NUM_ENGINES_SHIFT   8u
#define SBQ_BUILD_NUM_ENGINES_MASK    0x00000F00u
#define SBQ_BUILD_R_MAX_SHIFT         16u
#define SBQ_BUILD_R_MAX_MASK          0x00FF0000u
#define SBQ_BUILD_VALUE(d_max, engines, r_max) \
                                      (((r_max) << SBQ_BUILD_R_MAX_SHIFT) | \
                                       ((engines) << SBQ_BUILD_NUM_ENGINES_SHIFT) | \
                                       (d_max))

/* ===========================================================================
 * DIST : read-write, latched at the next round 0 like WINDOW to BASIS,
 *        from writes done two or more cycles before that round 0
 * =========================================================================== */
#define SBQ_DIST_OFFSET               0x008u
#define SBQ_DIST_D_SHIFT              0u
#define SBQ_DIST_D_MASK               0x0000001Fu
#define SBQ_DIST_RESET(d_max)         ((d_max) < 11u ? (d_max) : 11u)

/* ===========================================================================
 * WINDOW : read-write
 * =========================================================================== */
#define SBQ_WINDOW_OFFSET             0x00Cu
#define SBQ_WINDOW_C_SHIFT            0u
#define SBQ_WINDOW_C_MASK             0x0000001Fu
#define SBQ_WINDOW_U_SHIFT            8u
#define SBQ_WINDOW_U_MASK             0x00001F00u
#define SBQ_WINDOW_RESET(d_max)       ((SBQ_DIST_RESET(d_max) << SBQ_WINDOW_U_SHIFT) | \
                                       SBQ_DIST_RESET(d_max))

/* ===========================================================================
 * LATENCY : read-write
 * =========================================================================== */
#define SBQ_LATENCY_OFFSET            0x010u
#define SBQ_LATENCY_L_SHIFT           0u
#define SBQ_LATENCY_L_MASK            0x000FFFFFu
#define SBQ_LATENCY_RESET             10560u

/* ===========================================================================
 * BUDGET : read-write
 * =========================================================================== */
#define SBQ_BUDGET_OFFSET             0x014u
#define SBQ_BUDGET_BUDGET_SHIFT       0u
#define SBQ_BUDGET_BUDGET_MASK        0x0000FFFFu
#define SBQ_BUDGET_RESET              5000u

/* ===========================================================================
 * WEIGHT : read-write
 * =========================================================================== */
#define SBQ_WEIGHT_OFFSET             0x018u
#define SBQ_WEIGHT_W_SPACE_SHIFT      0u
#define SBQ_WEIGHT_W_SPACE_MASK       0x0000000Fu
#define SBQ_WEIGHT_W_TIME_SHIFT       8u
#define SBQ_WEIGHT_W_TIME_MASK        0x00000F00u
#define SBQ_WEIGHT_RESET              0x00000202u

/* ===========================================================================
 * BASIS : read-write, 0 X and 1 Z
 * =========================================================================== */
#define SBQ_BASIS_OFFSET              0x01Cu
#define SBQ_BASIS_INIT_SHIFT          0u
#define SBQ_BASIS_INIT_MASK           0x00000001u
#define SBQ_BASIS_READOUT_SHIFT       1u
#define SBQ_BASIS_READOUT_MASK        0x00000002u
#define SBQ_BASIS_RESET               0x00000000u

/* ===========================================================================
 * ENG_EN : read-write, acts on dispatches from three cycles after the write
 * =========================================================================== */
#define SBQ_ENG_EN_OFFSET             0x020u
#define SBQ_ENG_EN_MASK(engines)      ((1u << (engines)) - 1u)
#define SBQ_ENG_EN_RESET(engines)     SBQ_ENG_EN_MASK(engines)

/* ===========================================================================
 * ENG_RETIRE : write only, reads 0, never the last engine in service,
 *              answers pslverr around a core reset, aborts a running copy
 * =========================================================================== */
#define SBQ_ENG_RETIRE_OFFSET         0x024u
#define SBQ_ENG_RETIRE_MASK(engines)  SBQ_ENG_EN_MASK(engines)
#define SBQ_ENG_RETIRE_RESET          0x00000000u

/* ===========================================================================
 * ENG_RETIRED : read only, kept until a core reset
 * =========================================================================== */
#define SBQ_ENG_RETIRED_OFFSET        0x028u
#define SBQ_ENG_RETIRED_MASK(engines) SBQ_ENG_EN_MASK(engines)
#define SBQ_ENG_RETIRED_RESET         0x00000000u

/* ===========================================================================
 * ENG_READY : read only, bit e 0 after a core reset until engine e has
 *             scrubbed
 * =========================================================================== */
#define SBQ_ENG_READY_OFFSET          0x02Cu
#define SBQ_ENG_READY_MASK(engines)   SBQ_ENG_EN_MASK(engines)
#define SBQ_ENG_READY_RESET           0x00000000u

/* ===========================================================================
 * STATUS : write 1 to clear, sticky, a set in the cycle of a clear wins
 * =========================================================================== */
#define SBQ_STATUS_OFFSET             0x030u
#define SBQ_STATUS_ABORT              (1u << 0)
#define SBQ_STATUS_DROP               (1u << 1)
#define SBQ_STATUS_REJECT             (1u << 2)
#define SBQ_STATUS_OVERFLOW           (1u << 3)
#define SBQ_STATUS_NOT_DECODED        (1u << 4)
#define SBQ_STATUS_MISMATCH           (1u << 5)
#define SBQ_STATUS_RETIRED            (1u << 6)
#define SBQ_STATUS_LATE               (1u << 7)
#define SBQ_STATUS_BACKSTOP           (1u << 8)
#define SBQ_STATUS_MASK               0x000001FFu
#define SBQ_STATUS_RESET              0x00000000u

/* ===========================================================================
 * IRQ_EN : read-write, irq_o is the OR of STATUS & IRQ_EN
 * =========================================================================== */
#define SBQ_IRQ_EN_OFFSET             0x034u
#define SBQ_IRQ_EN_MASK               SBQ_STATUS_MASK
#define SBQ_IRQ_EN_RESET              0x00000000u

/* ===========================================================================
 * LIVE : read only, CORE_READY 0 after a core reset until every enabled
 *        engine has scrubbed
 * =========================================================================== */
#define SBQ_LIVE_OFFSET               0x038u
#define SBQ_LIVE_ACTIVE               (1u << 0)
#define SBQ_LIVE_CORE_READY           (1u << 1)
#define SBQ_LIVE_HELD                 (1u << 2)
#define SBQ_LIVE_MASK                 0x00000007u
#define SBQ_LIVE_RESET                0x00000000u

/* ===========================================================================
 * CNT_CLEAR : write only, reads 0, bit n clears counter n, an event in
 *             the cycle of the clear leaves the counter at 1
 * =========================================================================== */
#define SBQ_CNT_CLEAR_OFFSET          0x03Cu
#define SBQ_CNT_CLEAR_MASK            0x000001FFu
#define SBQ_CNT_CLEAR_RESET           0x00000000u

/* ===========================================================================
 * CNT_WINDOWS to CNT_DROP : read only, 32 bits, wrap to 0 with no status bit
 * =========================================================================== */
#define SBQ_CNT_WINDOWS               0u
#define SBQ_CNT_DUPLICATED            1u
#define SBQ_CNT_VOTED                 2u
#define SBQ_CNT_OVERFLOW              3u
#define SBQ_CNT_NOT_DECODED           4u
#define SBQ_CNT_MISMATCH              5u
#define SBQ_CNT_LATE                  6u
#define SBQ_CNT_ABORT                 7u
#define SBQ_CNT_DROP                  8u
#define SBQ_CNT_COUNT                 9u

#define SBQ_CNT_OFFSET(n)             (0x040u + 4u * (n))
#define SBQ_CNT_WINDOWS_OFFSET        0x040u
#define SBQ_CNT_DUPLICATED_OFFSET     0x044u
#define SBQ_CNT_VOTED_OFFSET          0x048u
#define SBQ_CNT_OVERFLOW_OFFSET       0x04Cu
#define SBQ_CNT_NOT_DECODED_OFFSET    0x050u
#define SBQ_CNT_MISMATCH_OFFSET       0x054u
#define SBQ_CNT_LATE_OFFSET           0x058u
#define SBQ_CNT_ABORT_OFFSET          0x05Cu
#define SBQ_CNT_DROP_OFFSET           0x060u
#define SBQ_CNT_RESET                 0x00000000u

/* ===========================================================================
 * LAST_ERR : read only, loaded at every mismatch, VALID set by every load
 *            and kept until an APB reset
 * =========================================================================== */
#define SBQ_LAST_ERR_OFFSET           0x070u
#define SBQ_LAST_ERR_BUF_SHIFT        0u
#define SBQ_LAST_ERR_BUF_MASK         0x00000007u
#define SBQ_LAST_ERR_BUF_GROWTH       (1u << 0)
#define SBQ_LAST_ERR_BUF_FUSION       (1u << 1)
#define SBQ_LAST_ERR_BUF_PEEL         (1u << 2)
#define SBQ_LAST_ERR_VALID            (1u << 3)
#define SBQ_LAST_ERR_COPY0_SHIFT      4u
#define SBQ_LAST_ERR_COPY0_MASK       0x000000F0u
#define SBQ_LAST_ERR_COPY1_SHIFT      8u
#define SBQ_LAST_ERR_COPY1_MASK       0x00000F00u
#define SBQ_LAST_ERR_COPY2_SHIFT      12u
#define SBQ_LAST_ERR_COPY2_MASK       0x0000F000u
#define SBQ_LAST_ERR_THREE            (1u << 16)
#define SBQ_LAST_ERR_MASK             0x0001FFFFu
#define SBQ_LAST_ERR_RESET            0x00000000u

/* ===========================================================================
 * GRAPH : read-write, latched at round 0 like DIST. CIRCUIT selects the
 *         circuit-level graph, whose bank must be loaded.
 * =========================================================================== */
#define SBQ_GRAPH_OFFSET              0x074u
#define SBQ_GRAPH_CIRCUIT             (1u << 0)
#define SBQ_GRAPH_RESET               0x00000000u

/* ===========================================================================
 * WEIGHT_BANK : read-write, latched at round 0 like DIST
 * =========================================================================== */
#define SBQ_WEIGHT_BANK_OFFSET        0x078u
#define SBQ_WEIGHT_BANK_BANK          (1u << 0)
#define SBQ_WEIGHT_BANK_RESET         0x00000000u

/* ===========================================================================
 * WT_ADDR : read-write, advanced by one half at every WT_DATA access that
 *           is not refused
 * =========================================================================== */
#define SBQ_WT_ADDR_OFFSET            0x07Cu
#define SBQ_WT_ADDR_HALF              (1u << 0)
#define SBQ_WT_ADDR_SLOT_SHIFT        1u
#define SBQ_WT_ADDR_SLOT_MASK         0x000001FEu
#define SBQ_WT_ADDR_BANK              (1u << 9)
#define SBQ_WT_ADDR_BASIS             (1u << 10)
#define SBQ_WT_ADDR_MASK              0x000007FFu
#define SBQ_WT_ADDR_RESET             0x00000000u
#define SBQ_WT_ADDR_VALUE(basis, bank, slot, half) \
                                      (((basis) << 10) | ((bank) << 9) | \
                                       ((slot) << SBQ_WT_ADDR_SLOT_SHIFT) | (half))

/* Vertex slot of plaquette (i, j) and the slots of one bank */
#define SBQ_WT_SLOT(d_max, i, j)      ((i) * (((d_max) + 1u) / 2u) + ((j) >> 1))
#define SBQ_WT_SLOTS(d_max)           ((((d_max) + 1u) / 2u) * ((d_max) + 1u))

/* ===========================================================================
 * WT_DATA : read-write, half 0 holds word bits 31:0 (fields 0 to 7) and
 *           half 1 word bits 35:32 (field 8) in its bits 3:0. Half 0 is
 *           written first, then half 1 stores the word. Every field but
 *           field 2 must be 1 to 15. Writes need all four byte strobes.
 * =========================================================================== */
#define SBQ_WT_DATA_OFFSET            0x080u
#define SBQ_WT_DATA_RESET             0x00000000u
#define SBQ_WT_FIELD_SHIFT(field)     (4u * ((field) & 7u))
#define SBQ_WT_FIELD_MASK             0x0000000Fu
#define SBQ_WT_FIELD_DR               0u
#define SBQ_WT_FIELD_DL               1u
#define SBQ_WT_FIELD_UNUSED           2u
#define SBQ_WT_FIELD_TD               3u
#define SBQ_WT_FIELD_AD               4u
#define SBQ_WT_FIELD_BD               5u
#define SBQ_WT_FIELD_HD               6u
#define SBQ_WT_FIELD_UL               7u
#define SBQ_WT_FIELD_UR               8u
#define SBQ_WT_DATA_HALF1_MASK        0x0000000Fu

/* ===========================================================================
 * WT_STATE : read only, LOADED bit (2 * basis + bank), live counts per bank
 * =========================================================================== */
#define SBQ_WT_STATE_OFFSET           0x084u
#define SBQ_WT_STATE_LOADED_SHIFT     0u
#define SBQ_WT_STATE_LOADED_MASK      0x0000000Fu
#define SBQ_WT_STATE_LOADED(basis, bank) \
                                      (1u << (2u * (basis) + (bank)))
#define SBQ_WT_STATE_COUNT0_SHIFT     8u
#define SBQ_WT_STATE_COUNT0_MASK      0x00000F00u
#define SBQ_WT_STATE_COUNT1_SHIFT     12u
#define SBQ_WT_STATE_COUNT1_MASK      0x0000F000u
#define SBQ_WT_STATE_RESET            0x00000000u

/* ===========================================================================
 * FLAGS : read-write, latched at round 0 like DIST. ENABLE adds a flag
 *         section to every packet of the experiment.
 * =========================================================================== */
#define SBQ_FLAGS_OFFSET              0x088u
#define SBQ_FLAGS_ENABLE              (1u << 0)
#define SBQ_FLAGS_RESET               0x00000000u

#endif /* SBQ_REGS_H */
