/* Yarram-SDA register map */

#ifndef YR_REGS_H
#define YR_REGS_H

/* Byte offsets in the 128 KiB AXI4-Lite space. Every register is 32 bits and
 * must be written with all four byte strobes. */

/* Global block */
#define YR_ID                      0x000u
#define YR_VERSION                 0x004u
#define YR_CTRL                    0x008u
#define YR_STATUS                  0x00Cu
#define YR_POOL_BASE_LO            0x010u
#define YR_POOL_BASE_HI            0x014u
#define YR_POOL_PAGES              0x018u
#define YR_TABLE_BASE_LO           0x020u
#define YR_TABLE_BASE_HI           0x024u
#define YR_TABLE_SLOTS             0x028u
#define YR_SOFTMAX_SCALE           0x030u
#define YR_QUANTUM                 0x034u
#define YR_STINT                   0x038u
#define YR_FAULT_COUNT             0x040u
#define YR_CMD_COUNT               0x044u
#define YR_ERROR_COUNT             0x048u
#define YR_AXI_ERROR_COUNT         0x04Cu
#define YR_SPILL_COUNT             0x050u
#define YR_FILL_COUNT              0x054u
#define YR_DBG_PAGE                0x060u
#define YR_DBG_PAGE_INFO           0x064u
#define YR_ATTR_OPERAND            0x070u
#define YR_ATTR_TABLE              0x074u
#define YR_ATTR_SAVE               0x078u
#define YR_ATTR_RING               0x07Cu
#define YR_ATTR_CPL                0x080u
#define YR_ATTR_URGENT             0x084u

/* Tenant blocks, offsets from YR_TENANT(t) */
#define YR_NUM_TENANTS             16u
#define YR_TENANT_BASE             0x01000u
#define YR_TENANT_STRIDE           0x00100u
#define YR_TENANT(t)               (YR_TENANT_BASE + YR_TENANT_STRIDE * (unsigned)(t))

#define YR_SQ_BASE_LO              0x00u
#define YR_SQ_BASE_HI              0x04u
#define YR_SQ_SIZE                 0x08u
#define YR_SQ_HEAD                 0x0Cu
#define YR_SQ_TAIL                 0x10u
#define YR_CQ_BASE_LO              0x14u
#define YR_CQ_BASE_HI              0x18u
#define YR_CQ_SIZE                 0x1Cu
#define YR_CQ_HEAD                 0x20u
#define YR_CQ_TAIL                 0x24u
#define YR_MSI_ADDR_LO             0x28u
#define YR_MSI_ADDR_HI             0x2Cu
#define YR_MSI_DATA                0x30u
#define YR_WEIGHT                  0x34u
#define YR_RESERVE                 0x38u
#define YR_LIMIT                   0x3Cu
#define YR_USED                    0x40u
#define YR_SAVE_BASE_LO            0x44u
#define YR_SAVE_BASE_HI            0x48u
#define YR_WIN_BASE_LO             0x4Cu
#define YR_WIN_BASE_HI             0x50u
#define YR_WIN_SIZE_LO             0x54u
#define YR_WIN_SIZE_HI             0x58u
#define YR_RING_CTRL               0x5Cu
#define YR_RING_STATUS             0x60u
#define YR_FAULT_SEQ               0x64u
#define YR_ARRAY_CYCLES            0x68u

/* Doorbell pages, one 4 KiB page per tenant, offsets from YR_DOORBELL(t) */
#define YR_DOORBELL_BASE           0x10000u
#define YR_DOORBELL_STRIDE         0x01000u
#define YR_DOORBELL(t)             (YR_DOORBELL_BASE + YR_DOORBELL_STRIDE * (unsigned)(t))

#define YR_DB_SQ_TAIL              0x0u
#define YR_DB_CQ_HEAD              0x4u

/* AXI4-Lite responses */
#define YR_RESP_OKAY               0x0u
#define YR_RESP_SLVERR             0x2u

/* Reset values. Registers that show an engine input give the value after a
 * reset of the whole engine. */
#define YR_ID_RESET                0x59445341u
#define YR_VERSION_RESET           0x00010000u
#define YR_CTRL_RESET              0x00000000u
#define YR_STATUS_RESET            0x00000001u
#define YR_POOL_BASE_LO_RESET      0x00000000u
#define YR_POOL_BASE_HI_RESET      0x00000000u
#define YR_POOL_PAGES_RESET        0x00010000u
#define YR_TABLE_BASE_LO_RESET     0x00000000u
#define YR_TABLE_BASE_HI_RESET     0x00000000u
#define YR_TABLE_SLOTS_RESET       0x00000000u
#define YR_SOFTMAX_SCALE_RESET     0x3DB504F3u
#define YR_QUANTUM_RESET           0x00000100u
#define YR_STINT_RESET             0x00000600u
#define YR_FAULT_COUNT_RESET       0x00000000u
#define YR_CMD_COUNT_RESET         0x00000000u
#define YR_ERROR_COUNT_RESET       0x00000000u
#define YR_AXI_ERROR_COUNT_RESET   0x00000000u
#define YR_SPILL_COUNT_RESET       0x00000000u
#define YR_FILL_COUNT_RESET        0x00000000u
#define YR_DBG_PAGE_RESET          0x00000000u
#define YR_DBG_PAGE_INFO_RESET     0x00000000u
#define YR_ATTR_OPERAND_RESET      0x00000032u
#define YR_ATTR_TABLE_RESET        0x00000033u
#define YR_ATTR_SAVE_RESET         0x00000033u
#define YR_ATTR_RING_RESET         0x00000033u
#define YR_ATTR_CPL_RESET          0x00000033u
#define YR_ATTR_URGENT_RESET       0x00000400u

#define YR_SQ_BASE_LO_RESET        0x00000000u
#define YR_SQ_BASE_HI_RESET        0x00000000u
#define YR_SQ_SIZE_RESET           0x00000000u
#define YR_SQ_HEAD_RESET           0x00000000u
#define YR_SQ_TAIL_RESET           0x00000000u
#define YR_CQ_BASE_LO_RESET        0x00000000u
#define YR_CQ_BASE_HI_RESET        0x00000000u
#define YR_CQ_SIZE_RESET           0x00000000u
#define YR_CQ_HEAD_RESET           0x00000000u
#define YR_CQ_TAIL_RESET           0x00000000u
#define YR_MSI_ADDR_LO_RESET       0x00000000u
#define YR_MSI_ADDR_HI_RESET       0x00000000u
#define YR_MSI_DATA_RESET          0x00000000u
#define YR_WEIGHT_RESET            0x00000001u
#define YR_RESERVE_RESET           0x00000000u
#define YR_LIMIT_RESET             0x00000000u
#define YR_USED_RESET              0x00000000u
#define YR_SAVE_BASE_LO_RESET      0x00000000u
#define YR_SAVE_BASE_HI_RESET      0x00000000u
#define YR_WIN_BASE_LO_RESET       0x00000000u
#define YR_WIN_BASE_HI_RESET       0x00000000u
#define YR_WIN_SIZE_LO_RESET       0x00000000u
#define YR_WIN_SIZE_HI_RESET       0x00000000u
#define YR_RING_CTRL_RESET         0x00000000u
#define YR_RING_STATUS_RESET       0x00000000u
#define YR_FAULT_SEQ_RESET         0x00000000u
#define YR_ARRAY_CYCLES_RESET      0x00000000u

#define YR_DB_SQ_TAIL_RESET        0x00000000u
#define YR_DB_CQ_HEAD_RESET        0x00000000u

/* Defined bits of each register. A write that sets any other bit is refused. */
#define YR_ID_MASK                 0xFFFFFFFFu
#define YR_VERSION_MASK            0xFFFFFFFFu
#define YR_CTRL_MASK               0x00000001u
#define YR_STATUS_MASK             0x00000001u
#define YR_POOL_BASE_LO_MASK       0xFFFFE000u
#define YR_POOL_BASE_HI_MASK       0x000000FFu
#define YR_POOL_PAGES_MASK         0x0001FFFFu
#define YR_TABLE_BASE_LO_MASK      0xFFFFF000u
#define YR_TABLE_BASE_HI_MASK      0x000000FFu
#define YR_TABLE_SLOTS_MASK        0x000007FFu
#define YR_SOFTMAX_SCALE_MASK      0xFFFFFFFFu
#define YR_QUANTUM_MASK            0x0000FFFFu
#define YR_STINT_MASK              0x0000FFFFu
#define YR_FAULT_COUNT_MASK        0xFFFFFFFFu
#define YR_CMD_COUNT_MASK          0xFFFFFFFFu
#define YR_ERROR_COUNT_MASK        0xFFFFFFFFu
#define YR_AXI_ERROR_COUNT_MASK    0xFFFFFFFFu
#define YR_SPILL_COUNT_MASK        0xFFFFFFFFu
#define YR_FILL_COUNT_MASK         0xFFFFFFFFu
#define YR_DBG_PAGE_MASK           0x0000FFFFu
#define YR_DBG_PAGE_INFO_MASK      0x80000FFFu
#define YR_ATTR_OPERAND_MASK       0x00000FF7u
#define YR_ATTR_TABLE_MASK         0x00000FF7u
#define YR_ATTR_SAVE_MASK          0x00000FF7u
#define YR_ATTR_RING_MASK          0x00000FF7u
#define YR_ATTR_CPL_MASK           0x00000FF7u
#define YR_ATTR_URGENT_MASK        0x00000F00u

#define YR_SQ_BASE_LO_MASK         0xFFFFFFC0u
#define YR_SQ_BASE_HI_MASK         0x000000FFu
#define YR_SQ_SIZE_MASK            0x00001FFFu
#define YR_SQ_HEAD_MASK            0x00000FFFu
#define YR_SQ_TAIL_MASK            0x00000FFFu
#define YR_CQ_BASE_LO_MASK         0xFFFFFFF0u
#define YR_CQ_BASE_HI_MASK         0x000000FFu
#define YR_CQ_SIZE_MASK            0x00001FFFu
#define YR_CQ_HEAD_MASK            0x00000FFFu
#define YR_CQ_TAIL_MASK            0x00000FFFu
#define YR_MSI_ADDR_LO_MASK        0xFFFFFFFCu
#define YR_MSI_ADDR_HI_MASK        0x000000FFu
#define YR_MSI_DATA_MASK           0xFFFFFFFFu
#define YR_WEIGHT_MASK             0x000000FFu
#define YR_RESERVE_MASK            0x0001FFFFu
#define YR_LIMIT_MASK              0x0001FFFFu
#define YR_USED_MASK               0x0001FFFFu
#define YR_SAVE_BASE_LO_MASK       0xFFFFFF00u
#define YR_SAVE_BASE_HI_MASK       0x000000FFu
#define YR_WIN_BASE_LO_MASK        0xFFFFFFFFu
#define YR_WIN_BASE_HI_MASK        0x000000FFu
#define YR_WIN_SIZE_LO_MASK        0xFFFFFFFFu
#define YR_WIN_SIZE_HI_MASK        0x000000FFu
#define YR_RING_CTRL_MASK          0x00000003u
#define YR_RING_STATUS_MASK        0x0000000Fu
#define YR_FAULT_SEQ_MASK          0x800001FFu
#define YR_ARRAY_CYCLES_MASK       0xFFFFFFFFu

#define YR_DB_SQ_TAIL_MASK         0x00000FFFu
#define YR_DB_CQ_HEAD_MASK         0x00000FFFu

/* Fields */
#define YR_CTRL_ENABLE             0x00000001u
#define YR_STATUS_IDLE             0x00000001u
#define YR_VERSION_MAJOR_SHIFT     16u
#define YR_VERSION_MAJOR_MASK      0xFFFF0000u
#define YR_VERSION_MINOR_MASK      0x0000FFFFu
#define YR_DBG_PAGE_INFO_COUNT_SHIFT 0u
#define YR_DBG_PAGE_INFO_COUNT_MASK  0x000000FFu
#define YR_DBG_PAGE_INFO_OWNER_SHIFT 8u
#define YR_DBG_PAGE_INFO_OWNER_MASK  0x00000F00u
#define YR_DBG_PAGE_INFO_DONE        0x80000000u
#define YR_ATTR_PROT_SHIFT         0u
#define YR_ATTR_PROT_MASK          0x00000007u
#define YR_ATTR_CACHE_SHIFT        4u
#define YR_ATTR_CACHE_MASK         0x000000F0u
#define YR_ATTR_QOS_SHIFT          8u
#define YR_ATTR_QOS_MASK           0x00000F00u
#define YR_RING_CTRL_ENABLE        0x00000001u
#define YR_RING_CTRL_CLEAR_HALT    0x00000002u
#define YR_RING_STATUS_HALTED      0x00000001u
#define YR_RING_STATUS_DESC_ERROR  0x00000002u
#define YR_RING_STATUS_CPL_ERROR   0x00000004u
#define YR_RING_STATUS_MSI_ERROR   0x00000008u
#define YR_FAULT_SEQ_VALID         0x80000000u
#define YR_FAULT_SEQ_SEQ_MASK      0x000001FFu

/* Limits and alignments */
#define YR_POOL_PAGES_MAX          65536u
#define YR_TABLE_SLOTS_MAX         1024u
#define YR_RING_SIZE_MIN           2u
#define YR_RING_SIZE_MAX           4096u
#define YR_WEIGHT_MAX              255u
#define YR_QUANTUM_MAX             65535u
#define YR_STINT_MAX               65535u
#define YR_LIMIT_MAX               65536u
#define YR_POOL_BASE_ALIGN         8192u
#define YR_TABLE_BASE_ALIGN        4096u
#define YR_SQ_BASE_ALIGN           64u
#define YR_CQ_BASE_ALIGN           16u
#define YR_MSI_ADDR_ALIGN          4u
#define YR_SAVE_BASE_ALIGN         256u
#define YR_SAVE_AREA_BYTES         (33u * 1024u)
#define YR_SQ_ENTRY_BYTES          64u
#define YR_CQ_ENTRY_BYTES          16u

#endif /* YR_REGS_H */
