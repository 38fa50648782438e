#ifndef TNB_REGS_H
#define TNB_REGS_H

/* BAR0 */
#define TNB_BAR0_SIZE                   0x4000u

/* General block */
#define TNB_ID                          0x000u
#define TNB_ID_VALUE                    0x544E4201u
#define TNB_WINDOWS                     0x004u
#define TNB_WINDOWS_SHIFT0_SHIFT        0u
#define TNB_WINDOWS_SHIFT0_MASK         0x0000003Fu
#define TNB_WINDOWS_SHIFT1_SHIFT        8u
#define TNB_WINDOWS_SHIFT1_MASK         0x00003F00u
#define TNB_SIDE                        0x008u
#define TNB_SIDE_B_SHIFT                0u
#define TNB_SIDE_B_MASK                 0x00000001u
#define TNB_ERR_CAUSE                   0x020u
#define TNB_ERR_CAUSE_VALID_SHIFT       31u
#define TNB_ERR_CAUSE_VALID_MASK        0x80000000u
#define TNB_ERR_CAUSE_CODE_SHIFT        0u
#define TNB_ERR_CAUSE_CODE_MASK         0x0000000Fu
#define TNB_ERR_HDR(n)                  (0x024u + 4u * (n))
#define TNB_ERR_HDRS                    4u
#define TNB_CNT_MALFORMED               0x040u
#define TNB_CNT_REFUSED                 0x044u
#define TNB_CNT_SEG_DROP                0x048u
#define TNB_CNT_UNEXP_CPL               0x04Cu

/* Error cause codes */
#define TNB_CAUSE_MALFORMED             1u
#define TNB_CAUSE_UNSUPPORTED           2u
#define TNB_CAUSE_NO_BAR                3u
#define TNB_CAUSE_MEM_DISABLED          4u
#define TNB_CAUSE_RID_MISS              5u
#define TNB_CAUSE_INVALID_SEG           6u
#define TNB_CAUSE_BAR0_LENGTH           7u
#define TNB_CAUSE_POISONED              8u
#define TNB_CAUSE_UNEXPECTED_CPL        9u
#define TNB_CAUSE_MASTER_OFF            10u
#define TNB_CAUSE_BAD_FUNCTION          11u

/* Containment block */
#define TNB_CONT_STATUS                 0x100u
#define TNB_CONT_STATUS_CONTAINED_SHIFT 0u
#define TNB_CONT_STATUS_CONTAINED_MASK  0x00000001u
#define TNB_CONT_STATUS_FLUSHED_SHIFT   1u
#define TNB_CONT_STATUS_FLUSHED_MASK    0x00000002u
#define TNB_CONT_STATUS_A_ARMED_SHIFT   2u
#define TNB_CONT_STATUS_A_ARMED_MASK    0x00000004u
#define TNB_CONT_STATUS_B_ARMED_SHIFT   3u
#define TNB_CONT_STATUS_B_ARMED_MASK    0x00000008u
#define TNB_CONT_STATUS_A_RESET_SHIFT   4u
#define TNB_CONT_STATUS_A_RESET_MASK    0x00000010u
#define TNB_CONT_STATUS_B_RESET_SHIFT   5u
#define TNB_CONT_STATUS_B_RESET_MASK    0x00000020u
#define TNB_CONT_CTRL                   0x104u
#define TNB_CONT_CTRL_ARM_SHIFT         0u
#define TNB_CONT_CTRL_ARM_MASK          0x00000001u
#define TNB_CONT_CTRL_ALL_ONES_SHIFT    8u
#define TNB_CONT_CTRL_ALL_ONES_MASK     0x00000100u
#define TNB_CONT_CAUSE                  0x108u
#define TNB_CONT_CAUSE_VALID_SHIFT      31u
#define TNB_CONT_CAUSE_VALID_MASK       0x80000000u
#define TNB_CONT_CAUSE_HDR_SHIFT        30u
#define TNB_CONT_CAUSE_HDR_MASK         0x40000000u
#define TNB_CONT_CAUSE_SIDE_SHIFT       8u
#define TNB_CONT_CAUSE_SIDE_MASK        0x00000100u
#define TNB_CONT_CAUSE_CODE_SHIFT       0u
#define TNB_CONT_CAUSE_CODE_MASK        0x00000007u
#define TNB_CONT_HDR(n)                 (0x110u + 4u * (n))
#define TNB_CONT_HDRS                   4u
#define TNB_CONT_DROPPED                0x120u
#define TNB_CPL_TIMEOUT                 0x140u
#define TNB_CPL_TIMEOUT_US_SHIFT        0u
#define TNB_CPL_TIMEOUT_US_MASK         0x0000FFFFu
#define TNB_CPL_TIMEOUT_MIN             1u
#define TNB_CPL_TIMEOUT_MAX             50000u
#define TNB_STALL_TIMEOUT               0x144u
#define TNB_STALL_TIMEOUT_US_SHIFT      0u
#define TNB_STALL_TIMEOUT_US_MASK       0x0000FFFFu

/* Containment event codes */
#define TNB_EVENT_LINK_DOWN             1u
#define TNB_EVENT_HOT_RESET             2u
#define TNB_EVENT_FLR                   3u
#define TNB_EVENT_INIT_FLR              4u
#define TNB_EVENT_STALL                 5u

/* Message block */
#define TNB_DB_STATUS                   0x200u
#define TNB_DB_MASK                     0x204u
#define TNB_PEER_DB_SET                 0x210u
#define TNB_EVENT_VECTOR                0x214u
#define TNB_EVENT_VECTOR_SHIFT          0u
#define TNB_EVENT_VECTOR_MASK           0x0000001Fu
#define TNB_SPAD(n)                     (0x240u + 4u * (n))
#define TNB_PEER_SPAD(n)                (0x280u + 4u * (n))
#define TNB_SPADS                       16u

/* Segment tables */
#define TNB_SEG_TABLE(w)                (0x1000u + 0x800u * (w))
#define TNB_SEG_ENTRY(w, n)             (TNB_SEG_TABLE(w) + 8u * (n))
#define TNB_SEG_ENTRIES                 256u
#define TNB_SEG_LOW                     0x0u
#define TNB_SEG_LOW_VALID_SHIFT         0u
#define TNB_SEG_LOW_VALID_MASK          0x00000001u
#define TNB_SEG_LOW_BASE_SHIFT          20u
#define TNB_SEG_LOW_BASE_MASK           0xFFF00000u
#define TNB_SEG_HIGH                    0x4u

/* Requester-ID table */
#define TNB_RID_ENTRY(n)                (0x2000u + 4u * (n))
#define TNB_RID_ENTRIES                 32u
#define TNB_RID_ENTRY_VALID_SHIFT       31u
#define TNB_RID_ENTRY_VALID_MASK        0x80000000u
#define TNB_RID_ENTRY_ID_SHIFT          0u
#define TNB_RID_ENTRY_ID_MASK           0x0000FFFFu
#define TNB_RID_CTRL                    0x2080u
#define TNB_RID_CTRL_ENABLE_SHIFT       0u
#define TNB_RID_CTRL_ENABLE_MASK        0x00000001u

/* MSI-X table and PBA */
#define TNB_MSIX_TABLE                  0x3000u
#define TNB_MSIX_ENTRY(n)               (TNB_MSIX_TABLE + 16u * (n))
#define TNB_MSIX_ENTRIES                32u
#define TNB_MSIX_ENTRY_SIZE             16u
#define TNB_MSIX_ADDR_LO                0x0u
#define TNB_MSIX_ADDR_HI                0x4u
#define TNB_MSIX_DATA                   0x8u
#define TNB_MSIX_CTRL                   0xCu
#define TNB_MSIX_CTRL_MASK_SHIFT        0u
#define TNB_MSIX_CTRL_MASK_MASK         0x00000001u
#define TNB_PBA                         0x3800u

#endif
