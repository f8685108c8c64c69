/* ============================================================================
 * shn_llc_regs.h : Schilthorn LLC register map for software
 * ============================================================================
 */
#ifndef SHN_LLC_REGS_H
#define SHN_LLC_REGS_H

/* ----------------------------------------------------------------------------
 * Global registers
 * ----------------------------------------------------------------------------
 */
#define SHN_LLC_ID                  0x000u
#define SHN_LLC_VERSION             0x004u
#define SHN_LLC_CFG0                0x008u
#define SHN_LLC_CFG1                0x00Cu
#define SHN_LLC_STATUS              0x010u
#define SHN_LLC_S_CAPABLE           0x014u
#define SHN_LLC_IRQ_STATUS          0x018u
#define SHN_LLC_IRQ_ENABLE          0x01Cu
#define SHN_LLC_CFG2                0x020u
#define SHN_LLC_MAINT_CMD           0x040u
#define SHN_LLC_MAINT_ADDR_LO       0x044u
#define SHN_LLC_MAINT_ADDR_HI       0x048u
#define SHN_LLC_MAINT_SETWAY        0x04Cu
#define SHN_LLC_MAINT_STATUS        0x050u

#define SHN_LLC_ID_VALUE            0x53484E4Cu
#define SHN_LLC_VERSION_VALUE       0x00010001u

/* reset values of the read-write registers */
#define SHN_LLC_IRQ_STATUS_RESET    0x00000000u
#define SHN_LLC_IRQ_ENABLE_RESET    0x00000000u
#define SHN_LLC_MAINT_CMD_RESET     0x00000000u
#define SHN_LLC_MAINT_ADDR_LO_RESET 0x00000000u
#define SHN_LLC_MAINT_ADDR_HI_RESET 0x00000000u
#define SHN_LLC_MAINT_SETWAY_RESET  0x00000000u

/* S_CAPABLE resets to the S_CAPABLE_RESET parameter, shown at its default.
 * Bits at and above NUM_CLIENTS read zero. */
#define SHN_LLC_S_CAPABLE_RESET     0xFFFFFFFFu

/* ----------------------------------------------------------------------------
 * Per-slice registers
 * ----------------------------------------------------------------------------
 */
#define SHN_LLC_SLICE_BASE          0x400u
#define SHN_LLC_SLICE_STRIDE        0x080u
#define SHN_LLC_SLICE(s, reg)       (SHN_LLC_SLICE_BASE + (s) * SHN_LLC_SLICE_STRIDE + (reg))

#define SHN_LLC_CNT_HIT             0x00u
#define SHN_LLC_CNT_MISS            0x04u
#define SHN_LLC_CNT_RVK             0x08u
#define SHN_LLC_CNT_INV             0x0Cu
#define SHN_LLC_CNT_FWD             0x10u
#define SHN_LLC_CNT_REJ             0x14u
#define SHN_LLC_ECC_CE_CNT          0x20u
#define SHN_LLC_ECC_UE_CNT          0x24u
#define SHN_LLC_ECC_CE_ADDR_LO      0x28u
#define SHN_LLC_ECC_CE_ADDR_HI      0x2Cu
#define SHN_LLC_ECC_CE_INFO         0x30u
#define SHN_LLC_ECC_UE_ADDR_LO      0x34u
#define SHN_LLC_ECC_UE_ADDR_HI      0x38u
#define SHN_LLC_ECC_UE_INFO         0x3Cu
#define SHN_LLC_TPAR_INFO           0x40u
#define SHN_LLC_TPAR_CNT            0x44u
#define SHN_LLC_AXI_ERR_ADDR_LO     0x48u
#define SHN_LLC_AXI_ERR_ADDR_HI     0x4Cu
#define SHN_LLC_AXI_ERR_INFO        0x50u
#define SHN_LLC_PROTO_INFO          0x54u
#define SHN_LLC_LOST_INFO           0x58u
#define SHN_LLC_LOST_WORDS          0x5Cu
#define SHN_LLC_LOST_OWNERS         0x60u
#define SHN_LLC_LOST_CNT            0x64u

#define SHN_LLC_CNT_MAX             0xFFFFFFFFu

/* reset values of the read-write slice registers */
#define SHN_LLC_ECC_CE_INFO_RESET   0x00000000u
#define SHN_LLC_ECC_UE_INFO_RESET   0x00000000u
#define SHN_LLC_TPAR_INFO_RESET     0x00000000u
#define SHN_LLC_AXI_ERR_INFO_RESET  0x00000000u
#define SHN_LLC_PROTO_INFO_RESET    0x00000000u
#define SHN_LLC_LOST_INFO_RESET     0x00000000u

/* ----------------------------------------------------------------------------
 * Configuration and status fields
 * ----------------------------------------------------------------------------
 */
#define SHN_LLC_CFG0_NUM_SLICES_SHIFT    0u
#define SHN_LLC_CFG0_NUM_SLICES_MASK     0x0000001Fu
#define SHN_LLC_CFG0_NUM_WAYS_SHIFT      8u
#define SHN_LLC_CFG0_NUM_WAYS_MASK       0x00001F00u
#define SHN_LLC_CFG0_LINE_BYTES_SHIFT    16u
#define SHN_LLC_CFG0_LINE_BYTES_MASK     0x00FF0000u
#define SHN_LLC_CFG0_NUM_CLIENTS_SHIFT   24u
#define SHN_LLC_CFG0_NUM_CLIENTS_MASK    0x3F000000u

#define SHN_LLC_CFG1_SET_W_SHIFT         0u
#define SHN_LLC_CFG1_SET_W_MASK          0x0000001Fu
#define SHN_LLC_CFG1_NUM_TRACKERS_SHIFT  8u
#define SHN_LLC_CFG1_NUM_TRACKERS_MASK   0x00007F00u
#define SHN_LLC_CFG1_SHARERS_EN_SHIFT    16u
#define SHN_LLC_CFG1_SHARERS_EN_MASK     0x00010000u
#define SHN_LLC_CFG1_PADDR_WIDTH_SHIFT   24u
#define SHN_LLC_CFG1_PADDR_WIDTH_MASK    0x3F000000u

#define SHN_LLC_CFG2_NUM_VBUFS_SHIFT     0u
#define SHN_LLC_CFG2_NUM_VBUFS_MASK      0x0000001Fu

#define SHN_LLC_STATUS_INIT_DONE         0x00000001u
#define SHN_LLC_STATUS_MAINT_BUSY        0x00000002u

/* ----------------------------------------------------------------------------
 * Error capture fields
 * ----------------------------------------------------------------------------
 */
#define SHN_LLC_INFO_VALID               0x80000000u

#define SHN_LLC_ECC_INFO_GRANULE_SHIFT   0u
#define SHN_LLC_ECC_INFO_GRANULE_MASK    0x0000001Fu
#define SHN_LLC_ECC_INFO_SYNDROME_SHIFT  8u
#define SHN_LLC_ECC_INFO_SYNDROME_MASK   0x0000FF00u

#define SHN_LLC_TPAR_INFO_SET_SHIFT      0u
#define SHN_LLC_TPAR_INFO_SET_MASK       0x0000FFFFu
#define SHN_LLC_TPAR_INFO_WAY_SHIFT      16u
#define SHN_LLC_TPAR_INFO_WAY_MASK       0x000F0000u

#define SHN_LLC_AXI_ERR_INFO_WRITE       0x00000001u
#define SHN_LLC_AXI_ERR_INFO_RESP_SHIFT  1u
#define SHN_LLC_AXI_ERR_INFO_RESP_MASK   0x00000006u

#define SHN_LLC_PROTO_INFO_CLIENT_SHIFT  0u
#define SHN_LLC_PROTO_INFO_CLIENT_MASK   0x0000001Fu
#define SHN_LLC_PROTO_INFO_TRK_SHIFT     8u
#define SHN_LLC_PROTO_INFO_TRK_MASK      0x00003F00u
#define SHN_LLC_PROTO_INFO_LOST_WB       0x00010000u

#define SHN_LLC_LOST_INFO_SET_SHIFT      0u
#define SHN_LLC_LOST_INFO_SET_MASK       0x0000FFFFu
#define SHN_LLC_LOST_INFO_WAY_SHIFT      16u
#define SHN_LLC_LOST_INFO_WAY_MASK       0x000F0000u
#define SHN_LLC_LOST_INFO_DIRTY          0x40000000u

/* ----------------------------------------------------------------------------
 * Interrupt status and enable bits
 * ----------------------------------------------------------------------------
 */
#define SHN_LLC_IRQ_ECC_CE               (1u << 0)
#define SHN_LLC_IRQ_ECC_UE               (1u << 1)
#define SHN_LLC_IRQ_TAG_PAR              (1u << 2)
#define SHN_LLC_IRQ_AXI_RD_ERR           (1u << 3)
#define SHN_LLC_IRQ_AXI_WR_ERR           (1u << 4)
#define SHN_LLC_IRQ_PROTO_ERR            (1u << 5)
#define SHN_LLC_IRQ_MAINT_DONE           (1u << 6)
#define SHN_LLC_IRQ_OWN_LOST             (1u << 7)
#define SHN_LLC_IRQ_ALL                  0x000000FFu

/* ----------------------------------------------------------------------------
 * Maintenance
 * ----------------------------------------------------------------------------
 */
#define SHN_LLC_MAINT_CMD_ACTION_SHIFT   0u
#define SHN_LLC_MAINT_CMD_ACTION_MASK    0x00000003u
#define SHN_LLC_MAINT_CMD_SCOPE_SHIFT    2u
#define SHN_LLC_MAINT_CMD_SCOPE_MASK     0x0000000Cu
#define SHN_LLC_MAINT_CMD_GO             0x80000000u

#define SHN_LLC_MAINT_ACT_CLEAN          1u
#define SHN_LLC_MAINT_ACT_INV            2u
#define SHN_LLC_MAINT_SCOPE_ADDR         0u
#define SHN_LLC_MAINT_SCOPE_SETWAY       1u
#define SHN_LLC_MAINT_SCOPE_ALL          2u

#define SHN_LLC_MAINT_SETWAY_SET_SHIFT   0u
#define SHN_LLC_MAINT_SETWAY_SET_MASK    0x0000FFFFu
#define SHN_LLC_MAINT_SETWAY_WAY_SHIFT   16u
#define SHN_LLC_MAINT_SETWAY_WAY_MASK    0x000F0000u

#define SHN_LLC_MAINT_STATUS_BUSY        0x00000001u
#define SHN_LLC_MAINT_STATUS_DONE        0x00000002u
#define SHN_LLC_MAINT_STATUS_ERROR       0x00000004u
#define SHN_LLC_MAINT_STATUS_REFUSED     0x00000008u

#endif /* SHN_LLC_REGS_H */
