/* Bharuch-L2 slice registers */

#ifndef BHR_L2_REGS_H
#define BHR_L2_REGS_H

/* Register offsets */
#define BHR_L2_ID_OFFSET           0x000u
#define BHR_L2_CONFIG_OFFSET       0x004u
#define BHR_L2_CTRL_OFFSET         0x008u
#define BHR_L2_TIMEOUT_OFFSET      0x00Cu
#define BHR_L2_BACKOFF_OFFSET      0x010u
#define BHR_L2_STATUS_OFFSET       0x014u
#define BHR_L2_IRQ_STATUS_OFFSET   0x018u
#define BHR_L2_IRQ_ENABLE_OFFSET   0x01Cu
#define BHR_L2_ERR_INFO_OFFSET     0x020u
#define BHR_L2_ERR_ADDR_LO_OFFSET  0x024u
#define BHR_L2_ERR_ADDR_HI_OFFSET  0x028u

/* ID */
#define BHR_L2_ID_ATOMICS_MASK     0x00000001u
#define BHR_L2_ID_ATOMICS_SHIFT    0
#define BHR_L2_ID_PREDICTOR_MASK   0x00000002u
#define BHR_L2_ID_PREDICTOR_SHIFT  1
#define BHR_L2_ID_VERSION_MASK     0x0000FF00u
#define BHR_L2_ID_VERSION_SHIFT    8
#define BHR_L2_ID_MAGIC_MASK       0xFFFF0000u
#define BHR_L2_ID_MAGIC_SHIFT      16
#define BHR_L2_ID_MAGIC            0x4248u
#define BHR_L2_ID_VERSION          1u

/* CONFIG */
#define BHR_L2_CONFIG_SLICE_MASK     0x000000FFu
#define BHR_L2_CONFIG_SLICE_SHIFT    0
#define BHR_L2_CONFIG_WAYS_MASK      0x0000FF00u
#define BHR_L2_CONFIG_WAYS_SHIFT     8
#define BHR_L2_CONFIG_TOKENS_MASK    0x00FF0000u
#define BHR_L2_CONFIG_TOKENS_SHIFT   16
#define BHR_L2_CONFIG_LOG2SETS_MASK  0xFF000000u
#define BHR_L2_CONFIG_LOG2SETS_SHIFT 24

/* CTRL, reset 0x3; an enable reads 0 when its option is not built */
#define BHR_L2_CTRL_RESET            0x00000003u
#define BHR_L2_CTRL_ATOMICS_MASK     0x00000001u
#define BHR_L2_CTRL_ATOMICS_SHIFT    0
#define BHR_L2_CTRL_PREDICTOR_MASK   0x00000002u
#define BHR_L2_CTRL_PREDICTOR_SHIFT  1

/* TIMEOUT in cycles */
#define BHR_L2_TIMEOUT_RESET         96u
#define BHR_L2_TIMEOUT_CYCLES_MASK   0x00000FFFu
#define BHR_L2_TIMEOUT_CYCLES_SHIFT  0

/* BACKOFF mask applied to the random backoff */
#define BHR_L2_BACKOFF_RESET         0x0000001Fu
#define BHR_L2_BACKOFF_MASK_MASK     0x0000001Fu
#define BHR_L2_BACKOFF_MASK_SHIFT    0

/* STATUS; the protocol error bit stays set until reset */
#define BHR_L2_STATUS_MEM_READY_MASK   0x00000001u
#define BHR_L2_STATUS_MEM_READY_SHIFT  0
#define BHR_L2_STATUS_PROTO_ERR_MASK   0x00000002u
#define BHR_L2_STATUS_PROTO_ERR_SHIFT  1
#define BHR_L2_STATUS_MSHR_BUSY_MASK   0x0000FF00u
#define BHR_L2_STATUS_MSHR_BUSY_SHIFT  8
#define BHR_L2_STATUS_WCB_VALID_MASK   0x00FF0000u
#define BHR_L2_STATUS_WCB_VALID_SHIFT  16

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE, reset 0 */
#define BHR_L2_IRQ_RESET             0x00000000u
#define BHR_L2_IRQ_AXI_READ_MASK     0x00000001u
#define BHR_L2_IRQ_AXI_READ_SHIFT    0
#define BHR_L2_IRQ_AXI_WRITE_MASK    0x00000002u
#define BHR_L2_IRQ_AXI_WRITE_SHIFT   1
#define BHR_L2_IRQ_PROTOCOL_MASK     0x00000004u
#define BHR_L2_IRQ_PROTOCOL_SHIFT    2
#define BHR_L2_IRQ_WCB_LOST_MASK     0x00000008u
#define BHR_L2_IRQ_WCB_LOST_SHIFT    3
#define BHR_L2_IRQ_ALL_MASK          0x0000000Fu

/* ERR_INFO, reset 0; write 1 to VALID to clear the log */
#define BHR_L2_ERR_INFO_KIND_MASK    0x00000007u
#define BHR_L2_ERR_INFO_KIND_SHIFT   0
#define BHR_L2_ERR_INFO_VALID_MASK   0x80000000u
#define BHR_L2_ERR_INFO_VALID_SHIFT  31

/* Error kinds */
#define BHR_L2_ERR_NONE              0u
#define BHR_L2_ERR_AXI_READ          1u
#define BHR_L2_ERR_AXI_WRITE         2u
#define BHR_L2_ERR_TOKEN_OVER        3u
#define BHR_L2_ERR_TWO_OWNERS        4u
#define BHR_L2_ERR_WCB_LOST          5u

/* ERR_ADDR_LO and ERR_ADDR_HI hold the byte address of the logged line, reset 0 */
#define BHR_L2_ERR_ADDR_LO_MASK      0xFFFFFFFFu
#define BHR_L2_ERR_ADDR_LO_SHIFT     0
#define BHR_L2_ERR_ADDR_HI_MASK      0x0000FFFFu
#define BHR_L2_ERR_ADDR_HI_SHIFT     0

#endif /* BHR_L2_REGS_H */
