/* Ikaite-RC APB4 register map */
#ifndef IKR_REGS_H
#define IKR_REGS_H

#include <stdint.h>

/* Global block */
#define IKR_ID                           0x000u
#define IKR_BUILD                        0x004u
#define IKR_MMIO_BASE_LO(port)           (0x010u + 0x10u * (port))
#define IKR_MMIO_BASE_HI(port)           (0x014u + 0x10u * (port))
#define IKR_MMIO_LIMIT_LO(port)          (0x018u + 0x10u * (port))
#define IKR_MMIO_LIMIT_HI(port)          (0x01Cu + 0x10u * (port))
#define IKR_CONFIG_BASE_LO               0x030u
#define IKR_CONFIG_BASE_HI               0x034u
#define IKR_ADMISSION                    0x038u
#define IKR_MMIO_B_BASE_LO(port)         (0x040u + 0x10u * (port))
#define IKR_MMIO_B_BASE_HI(port)         (0x044u + 0x10u * (port))
#define IKR_MMIO_B_LIMIT_LO(port)        (0x048u + 0x10u * (port))
#define IKR_MMIO_B_LIMIT_HI(port)        (0x04Cu + 0x10u * (port))
#define IKR_CONFIG_B_BASE_LO             0x060u
#define IKR_CONFIG_B_BASE_HI             0x064u

#define IKR_ID_VALUE                     0x494B0100u
#define IKR_BUILD_PORTS_MASK             0x0000000Fu
#define IKR_BUILD_FEC                    (1u << 8)
#define IKR_BUILD_SELECTIVE              (1u << 9)
#define IKR_BUILD_BIFURCATION            (1u << 10)
#define IKR_BUILD_REPLAY_DEPTH_SHIFT     16
#define IKR_BUILD_REPLAY_DEPTH_MASK      0xFFFF0000u
#define IKR_CONFIG_BASE_LO_MASK          0xE0000000u
#define IKR_CONFIG_B_BASE_LO_MASK        0xE0000000u
#define IKR_CONFIG_B_ENABLE              (1u << 0)
#define IKR_CONFIG_B_BASE_LO_RESET       0xE0000000u
#define IKR_CONFIG_B_BASE_HI_RESET       0xFFFFFFFFu
#define IKR_ADMISSION_TIMEOUT_MASK       0x0000FFFFu
#define IKR_ADMISSION_RESET              3200u

/* Window halves after reset, so every window is empty */
#define IKR_WINDOW_BASE_RESET            0xFFFFFFFFu
#define IKR_WINDOW_LIMIT_RESET           0x00000000u

/* Link blocks: a port's link A block, then the link B blocks with the same layout */
#define IKR_PORT_COUNT                   2u
#define IKR_PORT_BASE(port)              (0x100u * ((port) + 1u))
#define IKR_LINK_B_BASE(port)            (0x300u + 0x100u * (port))
#define IKR_MAP_END                      0x500u

#define IKR_PORT_CONTROL                 0x000u
#define IKR_PORT_COMMAND                 0x004u
#define IKR_PORT_IDENTITY                0x008u
#define IKR_CPL_TIMEOUT                  0x00Cu
#define IKR_STARVATION_TIMEOUT           0x010u
#define IKR_ACK_TIMEOUT                  0x014u
#define IKR_NAK_TIMEOUT                  0x018u
#define IKR_RECOVERY_TIMEOUT             0x01Cu
#define IKR_RECOVERY_RUN                 0x020u
#define IKR_FLOOD_LIMIT                  0x024u
#define IKR_ERROR_MASK                   0x028u
#define IKR_ERROR_SEVERITY               0x02Cu
#define IKR_ERROR_STATUS                 0x030u
#define IKR_LINK_STATUS                  0x034u
#define IKR_POSTED_DROPPED               0x038u
#define IKR_SEQUENCE                     0x03Cu
#define IKR_DMA_BASE_LO                  0x040u
#define IKR_DMA_BASE_HI                  0x044u
#define IKR_DMA_LIMIT_LO                 0x048u
#define IKR_DMA_LIMIT_HI                 0x04Cu
#define IKR_MSI_BASE_LO                  0x050u
#define IKR_MSI_BASE_HI                  0x054u
#define IKR_MSI_LIMIT_LO                 0x058u
#define IKR_MSI_LIMIT_HI                 0x05Cu
#define IKR_PARTNER_POSTED               0x060u
#define IKR_PARTNER_NON_POSTED           0x064u
#define IKR_PARTNER_COMPLETION           0x068u
#define IKR_ROUND_TRIP                   0x06Cu
#define IKR_HEADER_LOG(word)             (0x070u + 4u * (word))
#define IKR_ERROR_COUNT(error)           (0x080u + 4u * (error))
#define IKR_ERROR_COUNT16                0x0C0u
#define IKR_ERROR_SEVERITY1              0x0C4u
#define IKR_LANE_CONTROL                 0x0C8u
#define IKR_LANE_COMMAND                 0x0CCu
#define IKR_REPAIR_TIME                  0x0D0u
#define IKR_LANE_ERROR                   0x0D4u
#define IKR_LANE_RECOVERY                0x0D8u
#define IKR_LANE_STATUS                  0x0DCu
#define IKR_LANE_CORRECTED(pair)         (0x0E0u + 4u * (pair))
#define IKR_PORT_MODE                    0x0F0u

/* PORT_CONTROL */
#define IKR_PORT_CONTROL_ENABLE          (1u << 0)
#define IKR_PORT_CONTROL_SOFT_RESET      (1u << 1)
#define IKR_PORT_CONTROL_DISABLE_LINK    (1u << 2)
#define IKR_PORT_CONTROL_WRITE_FENCE     (1u << 3)
#define IKR_PORT_CONTROL_MAX_PAYLOAD_SHIFT 4
#define IKR_PORT_CONTROL_MAX_PAYLOAD_MASK  0x00000070u
#define IKR_PORT_CONTROL_MAX_READ_REQUEST_SHIFT 8
#define IKR_PORT_CONTROL_MAX_READ_REQUEST_MASK  0x00000700u
#define IKR_PORT_CONTROL_SIZE_CODE_MAX     2u
#define IKR_PORT_CONTROL_RESET           0x00000220u

/* PORT_COMMAND */
#define IKR_PORT_COMMAND_RELEASE         (1u << 0)
#define IKR_PORT_COMMAND_HEADER_LOG_CLEAR (1u << 1)

/* PORT_IDENTITY */
#define IKR_PORT_IDENTITY_REQUESTER_ID_MASK 0x0000FFFFu
#define IKR_PORT_IDENTITY_LINK_NUMBER_SHIFT 16
#define IKR_PORT_IDENTITY_LINK_NUMBER_MASK  0x00FF0000u

/* Timeouts and limits, reset values */
#define IKR_CPL_TIMEOUT_RESET            50000u
#define IKR_CPL_TIMEOUT_MIN              50u
#define IKR_CPL_TIMEOUT_MAX              50000u
#define IKR_STARVATION_TIMEOUT_RESET     10u
#define IKR_ACK_TIMEOUT_RESET            0u
#define IKR_ACK_TIMEOUT_AUTOMATIC        0u
#define IKR_NAK_TIMEOUT_RESET            0u
#define IKR_NAK_TIMEOUT_MASK             0x0000FFFFu
#define IKR_NAK_TIMEOUT_AUTOMATIC        0u
#define IKR_NAK_REPEAT_SHIFT             16
#define IKR_NAK_REPEAT_MASK              0x00FF0000u
#define IKR_NAK_REPEAT_RESET             32u
#define IKR_RECOVERY_TIMEOUT_RESET       8000u
#define IKR_RECOVERY_RUN_RESET           8u
#define IKR_FLOOD_LIMIT_RESET            16u

/* Registers of one field from bit 0 */
#define IKR_CPL_TIMEOUT_US_MASK          0x0000FFFFu
#define IKR_STARVATION_TIMEOUT_US_MASK   0x0000FFFFu
#define IKR_ACK_TIMEOUT_MASK             0x0000FFFFu
#define IKR_RECOVERY_TIMEOUT_MASK        0x0000FFFFu
#define IKR_RECOVERY_RUN_MASK            0x000000FFu
#define IKR_FLOOD_LIMIT_MASK             0x0000FFFFu

/* Error numbers: bit in mask and status, counter index */
#define IKR_ERR_MALFORMED                0u
#define IKR_ERR_UNEXPECTED_CPL           1u
#define IKR_ERR_CPL_LENGTH               2u
#define IKR_ERR_CPL_STATUS               3u
#define IKR_ERR_CPL_TIMEOUT              4u
#define IKR_ERR_CREDIT_OVERFLOW          5u
#define IKR_ERR_CREDIT_STARVATION        6u
#define IKR_ERR_CPL_FLOOD                7u
#define IKR_ERR_ADMISSION_TIMEOUT        8u
#define IKR_ERR_UNSUPPORTED_REQUEST      9u
#define IKR_ERR_SURPRISE_DOWN            10u
#define IKR_ERR_FEC_CORRECTED            11u
#define IKR_ERR_FLIT_UNCORRECTABLE       12u
#define IKR_ERR_REPLAY                   13u
#define IKR_ERR_RECOVERY                 14u
#define IKR_ERR_REPLAY_STALL             15u
#define IKR_ERR_WIDTH_CHANGE             16u
#define IKR_ERR_COUNT                    17u

#define IKR_SEVERITY_CORRECTABLE         0u
#define IKR_SEVERITY_ADVISORY            1u
#define IKR_SEVERITY_NON_FATAL           2u
#define IKR_SEVERITY_UNCORRECTABLE       3u

/* Errors 0 to 15 in ERROR_SEVERITY, error 16 in bits 1:0 of ERROR_SEVERITY1 */
#define IKR_SEVERITY_REG(error)          ((error) < 16u ? IKR_ERROR_SEVERITY : IKR_ERROR_SEVERITY1)
#define IKR_SEVERITY_SHIFT(error)        (2u * ((error) % 16u))
#define IKR_SEVERITY_MASK(error)         (3u << IKR_SEVERITY_SHIFT(error))

#define IKR_ERROR_MASK_BITS              0x0001FFFFu
#define IKR_ERROR_MASK_RESET             0x0000F800u
#define IKR_ERROR_SEVERITY_RESET         0x003BFEA7u
#define IKR_ERROR_SEVERITY1_RESET        0x00000000u
#define IKR_ERROR_STATUS_BITS            0x0001FFFFu

/* LINK_STATUS */
#define IKR_LINK_STATUS_STATE_MASK       0x00000007u
#define IKR_LINK_STATUS_UP               (1u << 4)
#define IKR_LINK_STATUS_CONTAINED        (1u << 5)
#define IKR_LINK_STATUS_QUIESCED         (1u << 6)
#define IKR_LINK_STATUS_HEADER_LOG_VALID (1u << 7)

#define IKR_LINK_DETECT                  0u
#define IKR_LINK_POLLING                 1u
#define IKR_LINK_CONFIG                  2u
#define IKR_LINK_L0                      3u
#define IKR_LINK_RECOVERY                4u
#define IKR_LINK_DISABLED                5u

/* SEQUENCE */
#define IKR_SEQUENCE_ACKED_MASK          0x000000FFu
#define IKR_SEQUENCE_NEXT_SHIFT          8
#define IKR_SEQUENCE_NEXT_MASK           0x0000FF00u
#define IKR_SEQUENCE_EXPECTED_SHIFT      16
#define IKR_SEQUENCE_EXPECTED_MASK       0x00FF0000u

/* ROUND_TRIP */
#define IKR_ROUND_TRIP_MASK              0x0000FFFFu
#define IKR_ROUND_TRIP_MAX               0xFFFFu

/* PARTNER_* credits */
#define IKR_CREDIT_DATA_MASK             0x00000FFFu
#define IKR_CREDIT_HEADER_SHIFT          16
#define IKR_CREDIT_HEADER_MASK           0x00FF0000u

#define IKR_ERROR_COUNT_MAX              0xFFFFu

/* Width codes of LANE_CONTROL and LANE_STATUS */
#define IKR_WIDTH_NONE                   0u
#define IKR_WIDTH_X2                     1u
#define IKR_WIDTH_X4                     2u
#define IKR_WIDTH_X8                     3u

/* LANE_CONTROL; MAX_WIDTH and STABLE_BLOCKS store 1 for a write of 0 */
#define IKR_LANE_CONTROL_MAX_WIDTH_MASK  0x00000003u
#define IKR_LANE_CONTROL_REPAIR_ENABLE   (1u << 4)
#define IKR_LANE_CONTROL_STABLE_BLOCKS_SHIFT 8
#define IKR_LANE_CONTROL_STABLE_BLOCKS_MASK  0x0000FF00u
#define IKR_LANE_CONTROL_RESET           0x00001013u

/* LANE_COMMAND, pulses */
#define IKR_LANE_COMMAND_RETRAIN         (1u << 0)
#define IKR_LANE_COMMAND_CLEAR_COUNTS    (1u << 1)

/* REPAIR_TIME; a write of 0 stores 1 */
#define IKR_REPAIR_TIME_US_MASK          0x0000FFFFu
#define IKR_REPAIR_TIME_RESET            1000u

/* LANE_ERROR; LIMIT 0 turns the trigger off, WINDOW_US stores 1 for a write of 0 */
#define IKR_LANE_ERROR_LIMIT_MASK        0x0000FFFFu
#define IKR_LANE_ERROR_WINDOW_US_SHIFT   16
#define IKR_LANE_ERROR_WINDOW_US_MASK    0xFFFF0000u
#define IKR_LANE_ERROR_RESET             0x006403E8u

/* LANE_RECOVERY; LIMIT 0 never makes a lane test long, WINDOW_US stores 1 for a write of 0 */
#define IKR_LANE_RECOVERY_LIMIT_MASK     0x0000000Fu
#define IKR_LANE_RECOVERY_WINDOW_US_SHIFT 16
#define IKR_LANE_RECOVERY_WINDOW_US_MASK 0xFFFF0000u
#define IKR_LANE_RECOVERY_RESET          0x27100004u

/* LANE_STATUS */
#define IKR_LANE_STATUS_WIDTH_MASK       0x00000003u
#define IKR_LANE_STATUS_GROUP_SHIFT      2
#define IKR_LANE_STATUS_GROUP_MASK       0x0000000Cu
#define IKR_LANE_STATUS_OLD_WIDTH_SHIFT  4
#define IKR_LANE_STATUS_OLD_WIDTH_MASK   0x00000030u
#define IKR_LANE_STATUS_LANE_TEST        (1u << 6)
#define IKR_LANE_STATUS_LONG_TEST        (1u << 7)
#define IKR_LANE_STATUS_RECEIVE_MASK_SHIFT 8
#define IKR_LANE_STATUS_RECEIVE_MASK_MASK  0x0000FF00u
#define IKR_LANE_STATUS_PARTNER_MASK_SHIFT 16
#define IKR_LANE_STATUS_PARTNER_MASK_MASK  0x00FF0000u
#define IKR_LANE_STATUS_BAD_LANES_SHIFT  24
#define IKR_LANE_STATUS_BAD_LANES_MASK   0xFF000000u

/* LANE_CORRECTED01 to LANE_CORRECTED67: lane 2k in bits 15:0, lane 2k+1 in bits 31:16 */
#define IKR_LANE_CORRECTED_SHIFT(lane)   (16u * ((lane) % 2u))
#define IKR_LANE_CORRECTED_MASK(lane)    (0xFFFFu << IKR_LANE_CORRECTED_SHIFT(lane))
#define IKR_LANE_CORRECTED_REG(lane)     IKR_LANE_CORRECTED((lane) / 2u)

/* PORT_MODE; COMMAND and REFUSED_CLEAR are taken in the link A block only */
#define IKR_PORT_MODE_MODE               (1u << 0)
#define IKR_PORT_MODE_PRESENT            (1u << 1)
#define IKR_PORT_MODE_COMMAND            (1u << 4)
#define IKR_PORT_MODE_REFUSED            (1u << 8)
#define IKR_PORT_MODE_REFUSED_CLEAR      (1u << 8)
#define IKR_PORT_MODE_X8                 0u
#define IKR_PORT_MODE_BIFURCATED         1u
#define IKR_PORT_MODE_RESET              IKR_PORT_MODE_PRESENT
#define IKR_PORT_MODE_B_RESET            0x00000000u

static inline uint32_t ikr_port_reg(uint32_t port, uint32_t offset)
{
    return IKR_PORT_BASE(port) + offset;
}

static inline uint32_t ikr_link_b_reg(uint32_t port, uint32_t offset)
{
    return IKR_LINK_B_BASE(port) + offset;
}

#endif /* IKR_REGS_H */
