/* Rimini-IOCB registers */

#ifndef RIM_REGS_H
#define RIM_REGS_H

/* Register offsets */
#define RIM_REG_ID                     0x000u
#define RIM_REG_BUILD                  0x004u
#define RIM_REG_CONTROL                0x008u
#define RIM_REG_STATUS                 0x00Cu
#define RIM_REG_LINK_CONTROL           0x010u
#define RIM_REG_LINK_STATUS            0x014u
#define RIM_REG_IRQ_STATUS             0x018u
#define RIM_REG_IRQ_ENABLE             0x01Cu
#define RIM_REG_TIMEOUT_BASE           0x020u
#define RIM_REG_PARKED_THRESHOLD       0x024u
#define RIM_REG_PARKED_COUNT           0x028u
#define RIM_REG_FIRST_ERROR            0x030u
#define RIM_REG_FIRST_ERROR_ADDR_LOW   0x034u
#define RIM_REG_FIRST_ERROR_ADDR_HIGH  0x038u
#define RIM_REG_ERROR_OVERFLOW         0x03Cu
#define RIM_REG_ECC_CORRECTED          0x040u
#define RIM_REG_ECC_UNCORRECTED        0x044u
#define RIM_REG_LATE_RESPONSES         0x048u
#define RIM_REG_FENCE_LOW              0x050u
#define RIM_REG_FENCE_HIGH             0x054u
#define RIM_REG_FENCE_CLEAR_LOW        0x058u
#define RIM_REG_FENCE_CLEAR_HIGH       0x05Cu

/* RegId */
#define RIM_BLOCK_ID                   0x52494D31u

/* RegBuild */
#define RIM_BUILD_TRACKERS_SHIFT       0u
#define RIM_BUILD_TRACKERS_MASK        0x0000FFFFu
#define RIM_BUILD_STREAMS_SHIFT        16u
#define RIM_BUILD_STREAMS_MASK         0x00FF0000u
#define RIM_BUILD_BEAT_BYTES_SHIFT     24u
#define RIM_BUILD_BEAT_BYTES_MASK      0xFF000000u

/* RegControl */
#define RIM_CONTROL_HOLD_DOWN_SHIFT     0u
#define RIM_CONTROL_HOLD_DOWN_MASK      0x00000001u
#define RIM_CONTROL_DRAIN_REQUEST_SHIFT 1u
#define RIM_CONTROL_DRAIN_REQUEST_MASK  0x00000002u

/* RegStatus */
#define RIM_STATUS_LINK_STATE_SHIFT    0u
#define RIM_STATUS_LINK_STATE_MASK     0x00000007u
#define RIM_STATUS_IRQ_SHIFT           3u
#define RIM_STATUS_IRQ_MASK            0x00000008u
#define RIM_STATUS_FENCED_SHIFT        4u
#define RIM_STATUS_FENCED_MASK         0x00000010u

/* RegLinkControl, drain timeout in units of 256 cycles */
#define RIM_LINK_CONTROL_DRAIN_TIMEOUT_SHIFT  0u
#define RIM_LINK_CONTROL_DRAIN_TIMEOUT_MASK   0x0000FFFFu
#define RIM_DRAIN_TIMEOUT_UNIT_CYCLES         256u

/* RegLinkStatus */
#define RIM_LINK_STATUS_STATE_SHIFT    0u
#define RIM_LINK_STATUS_STATE_MASK     0x00000007u

/* Link states */
#define RIM_LINK_DOWN                  0u
#define RIM_LINK_ACTIVATING            1u
#define RIM_LINK_UP                    2u
#define RIM_LINK_DRAIN                 3u
#define RIM_LINK_DEACTIVATE            4u
#define RIM_LINK_RESET                 5u

/* Error codes, also the bit numbers of RegIrqStatus and RegIrqEnable */
#define RIM_ERR_AXI_PROTOCOL           1u
#define RIM_ERR_NDERR                  2u
#define RIM_ERR_DERR                   3u
#define RIM_ERR_WRITE_TIMEOUT          4u
#define RIM_ERR_READ_TIMEOUT           5u
#define RIM_ERR_WB_TIMEOUT             6u
#define RIM_ERR_ECC_CORRECTED          7u
#define RIM_ERR_ECC_UNCORRECTED        8u
#define RIM_ERR_LINK_PARITY            9u
#define RIM_ERR_LINK_PROTOCOL          10u
#define RIM_ERR_LATE_RESPONSE          11u
#define RIM_ERR_PARKED                 12u
#define RIM_ERR_LOST_LINE              13u

#define RIM_ERR_BIT(code)              (1u << (code))
#define RIM_ERR_EVENTS_MASK            0x00003FFEu

/* RegTimeoutBase */
#define RIM_TIMEOUT_BASE_SHIFT         0u
#define RIM_TIMEOUT_BASE_MASK          0x0000FFFFu

/* RegParkedThreshold and RegParkedCount */
#define RIM_PARKED_THRESHOLD_MASK      0x0000FFFFu
#define RIM_PARKED_COUNT_MASK          0x0000FFFFu

/* RegFirstError */
#define RIM_FIRST_ERROR_CODE_SHIFT     0u
#define RIM_FIRST_ERROR_CODE_MASK      0x0000000Fu
#define RIM_FIRST_ERROR_TRACKER_SHIFT  8u
#define RIM_FIRST_ERROR_TRACKER_MASK   0x0000FF00u
#define RIM_FIRST_ERROR_STREAM_SHIFT   16u
#define RIM_FIRST_ERROR_STREAM_MASK    0x003F0000u
#define RIM_FIRST_ERROR_VALID_SHIFT    31u
#define RIM_FIRST_ERROR_VALID_MASK     0x80000000u

/* RegFirstErrorAddrHigh */
#define RIM_FIRST_ERROR_ADDR_HIGH_MASK 0x0000FFFFu

/* RegErrorOverflow */
#define RIM_ERROR_OVERFLOW_MASK        0x00000001u

/* Reset values */
#define RIM_CONTROL_RESET              0x00000000u
#define RIM_LINK_CONTROL_RESET         0x00000040u
#define RIM_TIMEOUT_BASE_RESET         0x00000400u
#define RIM_PARKED_THRESHOLD_RESET     0x00000000u

#endif
