/* =============================================================================
 * arn_regs.h : register map of the Arnhem-TSN switch
 * =============================================================================
 */

#ifndef ARN_REGS_H
#define ARN_REGS_H

/* -----------------------------------------------------------------------------
 * Block bases, 24-bit AXI4-Lite byte addresses
 * -----------------------------------------------------------------------------
 */
#define ARN_MGMT_BASE                           0x000000u
#define ARN_TIME_BASE_BASE                      0x010000u
#define ARN_FORWARD_BASE                        0x020000u
#define ARN_BUFFER_MANAGER_BASE                 0x030000u
#define ARN_QUEUE_MANAGER_BASE                  0x040000u
#define ARN_EGRESS_EDITOR_BASE                  0x050000u
#define ARN_STATISTICS_BASE                     0x060000u
#define ARN_STREAM_FILTERING_BASE               0x070000u
#define ARN_PORT_MAC_BASE                       0x100000u
#define ARN_EGRESS_SCHEDULER_BASE               0x200000u
#define ARN_PORT_STRIDE                         0x010000u

/* -----------------------------------------------------------------------------
 * Management block
 * -----------------------------------------------------------------------------
 * NUM_PORTS, BUFFER_BYTES and NUM_STREAMS reset to the build values, given
 * here for the default build.
 */
#define ARN_MGMT_ID_OFFSET                      0x000u
#define ARN_MGMT_ID_RESET                       0x41524E54u
#define ARN_MGMT_VERSION_OFFSET                 0x004u
#define ARN_MGMT_VERSION_RESET                  0x00010000u
#define ARN_MGMT_NUM_PORTS_OFFSET               0x008u
#define ARN_MGMT_NUM_PORTS_RESET                0x00000008u
#define ARN_MGMT_BUFFER_BYTES_OFFSET            0x00Cu
#define ARN_MGMT_BUFFER_BYTES_RESET             0x00100000u
#define ARN_MGMT_NUM_STREAMS_OFFSET             0x010u
#define ARN_MGMT_NUM_STREAMS_RESET              0x00000400u
#define ARN_MGMT_INIT_STATUS_OFFSET             0x014u
#define ARN_MGMT_INIT_STATUS_RESET              0x00000001u
#define ARN_MGMT_SCRATCH_OFFSET                 0x018u
#define ARN_MGMT_SCRATCH_RESET                  0x00000000u
#define ARN_MGMT_IRQ_STATUS_OFFSET              0x020u
#define ARN_MGMT_IRQ_STATUS_RESET               0x00000000u
#define ARN_MGMT_IRQ_MASK_OFFSET                0x024u
#define ARN_MGMT_IRQ_MASK_RESET                 0x00000000u
#define ARN_MGMT_TS_COUNT_OFFSET                0x040u
#define ARN_MGMT_TS_COUNT_RESET                 0x00000000u
#define ARN_MGMT_TS_OVERFLOW_OFFSET             0x044u
#define ARN_MGMT_TS_OVERFLOW_RESET              0x00000000u
#define ARN_MGMT_TS_PORT_TAG_OFFSET             0x048u
#define ARN_MGMT_TS_PORT_TAG_RESET              0x00000000u
#define ARN_MGMT_TS_SEC_HIGH_OFFSET             0x04Cu
#define ARN_MGMT_TS_SEC_HIGH_RESET              0x00000000u
#define ARN_MGMT_TS_SEC_LOW_OFFSET              0x050u
#define ARN_MGMT_TS_SEC_LOW_RESET               0x00000000u
#define ARN_MGMT_TS_NS_OFFSET                   0x054u
#define ARN_MGMT_TS_NS_RESET                    0x00000000u
#define ARN_MGMT_CPU_RX_DROPS_OFFSET            0x060u
#define ARN_MGMT_CPU_RX_DROPS_RESET             0x00000000u

/* interrupt bits */
#define ARN_MGMT_IRQ_TS_READY                   0x1u
#define ARN_MGMT_IRQ_TS_OVERFLOW                0x2u
#define ARN_MGMT_IRQ_CPU_RX_DROP                0x4u
#define ARN_MGMT_IRQ_FRER_LATENT_ERROR          0x8u

/* -----------------------------------------------------------------------------
 * Egress editor block
 * -----------------------------------------------------------------------------
 * One PCP_REMAP register per port, at offset + port x stride.
 */
#define ARN_EGRESS_EDITOR_PCP_REMAP_OFFSET      0x000u
#define ARN_EGRESS_EDITOR_PCP_REMAP_STRIDE      0x004u
#define ARN_EGRESS_EDITOR_PCP_REMAP_RESET       0x00FAC688u

/* -----------------------------------------------------------------------------
 * FRER block
 * -----------------------------------------------------------------------------
 * RCVY_COMMAND and SEQGEN_COMMAND are write-only and have no reset value.
 */
#define ARN_FRER_BASE                           0x080000u
#define ARN_FRER_STATUS_OFFSET                  0x000u
#define ARN_FRER_STATUS_RESET                   0x00000001u
#define ARN_FRER_RTAG_STRIP_OFFSET              0x004u
#define ARN_FRER_RTAG_STRIP_RESET               0x00000000u
#define ARN_FRER_RCVY_INDEX_OFFSET              0x010u
#define ARN_FRER_RCVY_INDEX_RESET               0x00000000u
#define ARN_FRER_RCVY_CONFIG_OFFSET             0x014u
#define ARN_FRER_RCVY_CONFIG_RESET              0x00000200u
#define ARN_FRER_RCVY_RESET_PERIOD_OFFSET       0x018u
#define ARN_FRER_RCVY_RESET_PERIOD_RESET        0x00000000u
#define ARN_FRER_LATENT_DIFFERENCE_OFFSET       0x01Cu
#define ARN_FRER_LATENT_DIFFERENCE_RESET        0x00000000u
#define ARN_FRER_LATENT_PERIOD_OFFSET           0x020u
#define ARN_FRER_LATENT_PERIOD_RESET            0x00000000u
#define ARN_FRER_LATENT_PATHS_OFFSET            0x024u
#define ARN_FRER_LATENT_PATHS_RESET             0x00000000u
#define ARN_FRER_LATENT_RESET_PERIOD_OFFSET     0x028u
#define ARN_FRER_LATENT_RESET_PERIOD_RESET      0x00000000u
#define ARN_FRER_RCVY_COMMAND_OFFSET            0x02Cu
#define ARN_FRER_RCVY_STATE_OFFSET              0x030u
#define ARN_FRER_RCVY_STATE_RESET               0x00000000u
#define ARN_FRER_RCVY_HISTORY_LOW_OFFSET        0x034u
#define ARN_FRER_RCVY_HISTORY_LOW_RESET         0x00000000u
#define ARN_FRER_RCVY_HISTORY_HIGH_OFFSET       0x038u
#define ARN_FRER_RCVY_HISTORY_HIGH_RESET        0x00000000u
#define ARN_FRER_LATENT_ACCUMULATOR_OFFSET      0x03Cu
#define ARN_FRER_LATENT_ACCUMULATOR_RESET       0x00000000u
#define ARN_FRER_SEQGEN_INDEX_OFFSET            0x040u
#define ARN_FRER_SEQGEN_INDEX_RESET             0x00000000u
#define ARN_FRER_SEQGEN_VALUE_OFFSET            0x044u
#define ARN_FRER_SEQGEN_VALUE_RESET             0x00000000u
#define ARN_FRER_SEQGEN_COMMAND_OFFSET          0x048u

/* command codes */
#define ARN_FRER_RCVY_WRITE                     0x1u
#define ARN_FRER_RCVY_READ                      0x2u
#define ARN_FRER_RCVY_CLEAR                     0x3u
#define ARN_FRER_SEQGEN_WRITE                   0x1u
#define ARN_FRER_SEQGEN_READ                    0x2u

/* -----------------------------------------------------------------------------
 * Statistics block
 * -----------------------------------------------------------------------------
 */
#define ARN_STATISTICS_INDEX_OFFSET             0x000u
#define ARN_STATISTICS_INDEX_RESET              0x00000000u
#define ARN_STATISTICS_VALUE_LOW_OFFSET         0x004u
#define ARN_STATISTICS_VALUE_LOW_RESET          0x00000000u
#define ARN_STATISTICS_VALUE_HIGH_OFFSET        0x008u
#define ARN_STATISTICS_VALUE_HIGH_RESET         0x00000000u
#define ARN_STATISTICS_CONTROL_OFFSET           0x00Cu
#define ARN_STATISTICS_CONTROL_RESET            0x00000000u
#define ARN_STATISTICS_CONTROL_CLEAR            0x1u

/* counter index = port x ARN_STATISTICS_PORT_STRIDE + id */
#define ARN_STATISTICS_PORT_STRIDE              64u
#define ARN_STATISTICS_ID_RX_FRAMES             0u
#define ARN_STATISTICS_ID_RX_BYTES              1u
#define ARN_STATISTICS_ID_TX_FRAMES             2u
#define ARN_STATISTICS_ID_TX_BYTES              3u
#define ARN_STATISTICS_ID_RX_FCS                4u
#define ARN_STATISTICS_ID_RX_RUNT               5u
#define ARN_STATISTICS_ID_RX_OVERSIZE           6u
#define ARN_STATISTICS_ID_RX_CODING             7u
#define ARN_STATISTICS_ID_RX_ABORT              8u
#define ARN_STATISTICS_ID_RX_OTHER_ERROR        9u
#define ARN_STATISTICS_ID_RX_VLAN               10u
#define ARN_STATISTICS_ID_RX_NO_DEST            11u
#define ARN_STATISTICS_ID_RX_FILTER             12u
#define ARN_STATISTICS_ID_RX_SDU                13u
#define ARN_STATISTICS_ID_RX_DUPLICATE          14u
#define ARN_STATISTICS_ID_RX_QUEUE_FULL         15u
#define ARN_STATISTICS_ID_RX_OVERFLOW           16u
#define ARN_STATISTICS_ID_TX_SDU_DROP           17u
#define ARN_STATISTICS_ID_TX_CLASS_FRAMES       32u
#define ARN_STATISTICS_ID_TX_CLASS_BYTES        40u
#define ARN_STATISTICS_ID_QUEUE_DROP            48u
#define ARN_STATISTICS_ID_TX_CLASS_SDU          56u

/* stream counter index = ARN_STATISTICS_STREAM_INDEX + stream x 8 + counter */
#define ARN_STATISTICS_STREAM_INDEX             0x8000u
#define ARN_STATISTICS_STREAM_STRIDE            8u
#define ARN_STATISTICS_STREAM_MATCHING          0u
#define ARN_STATISTICS_STREAM_PASSING           1u
#define ARN_STATISTICS_STREAM_NOT_PASSING       2u
#define ARN_STATISTICS_STREAM_PASSING_SDU       3u
#define ARN_STATISTICS_STREAM_NOT_PASSING_SDU   4u
#define ARN_STATISTICS_STREAM_RED               5u

/* FRER counter index = ARN_STATISTICS_FRER_INDEX + function x 8 + counter */
#define ARN_STATISTICS_FRER_INDEX               0x4000u
#define ARN_STATISTICS_FRER_STRIDE              8u
#define ARN_STATISTICS_FRER_OUT_OF_ORDER        0u
#define ARN_STATISTICS_FRER_PASSED              1u
#define ARN_STATISTICS_FRER_DISCARDED           2u
#define ARN_STATISTICS_FRER_LOST                3u
#define ARN_STATISTICS_FRER_TAGLESS             4u
#define ARN_STATISTICS_FRER_RESETS              5u
#define ARN_STATISTICS_FRER_LATENT_RESETS       6u
#define ARN_STATISTICS_FRER_ROGUE               7u

/* -----------------------------------------------------------------------------
 * Time base block
 * -----------------------------------------------------------------------------
 * RX_DELAY and TX_DELAY repeat per port at offset + port x stride.
 */
#define ARN_TIME_BASE_CONTROL_OFFSET            0x000u
#define ARN_TIME_BASE_CONTROL_RESET             0x00000000u
#define ARN_TIME_BASE_SET_SEC_HIGH_OFFSET       0x010u
#define ARN_TIME_BASE_SET_SEC_HIGH_RESET        0x00000000u
#define ARN_TIME_BASE_SET_SEC_LOW_OFFSET        0x014u
#define ARN_TIME_BASE_SET_SEC_LOW_RESET         0x00000000u
#define ARN_TIME_BASE_SET_NS_OFFSET             0x018u
#define ARN_TIME_BASE_SET_NS_RESET              0x00000000u
#define ARN_TIME_BASE_OFFSET_SEC_OFFSET         0x020u
#define ARN_TIME_BASE_OFFSET_SEC_RESET          0x00000000u
#define ARN_TIME_BASE_OFFSET_NS_OFFSET          0x024u
#define ARN_TIME_BASE_OFFSET_NS_RESET           0x00000000u
#define ARN_TIME_BASE_INC_NS_OFFSET             0x030u
#define ARN_TIME_BASE_INC_NS_RESET              0x00000002u
#define ARN_TIME_BASE_INC_FRAC_OFFSET           0x034u
#define ARN_TIME_BASE_INC_FRAC_RESET            0x38E38E39u
#define ARN_TIME_BASE_TIME_SEC_HIGH_OFFSET      0x040u
#define ARN_TIME_BASE_TIME_SEC_HIGH_RESET       0x00000000u
#define ARN_TIME_BASE_TIME_SEC_LOW_OFFSET       0x044u
#define ARN_TIME_BASE_TIME_SEC_LOW_RESET        0x00000000u
#define ARN_TIME_BASE_TIME_NS_OFFSET            0x048u
#define ARN_TIME_BASE_TIME_NS_RESET             0x00000000u
#define ARN_TIME_BASE_TIME_FRAC_OFFSET          0x04Cu
#define ARN_TIME_BASE_TIME_FRAC_RESET           0x00000000u
#define ARN_TIME_BASE_CYCLE_LOW_OFFSET          0x050u
#define ARN_TIME_BASE_CYCLE_LOW_RESET           0x00000000u
#define ARN_TIME_BASE_CYCLE_HIGH_OFFSET         0x054u
#define ARN_TIME_BASE_CYCLE_HIGH_RESET          0x00000000u
#define ARN_TIME_BASE_RX_DELAY_OFFSET           0x100u
#define ARN_TIME_BASE_RX_DELAY_STRIDE           0x008u
#define ARN_TIME_BASE_RX_DELAY_RESET            0x00000006u
#define ARN_TIME_BASE_TX_DELAY_OFFSET           0x104u
#define ARN_TIME_BASE_TX_DELAY_STRIDE           0x008u
#define ARN_TIME_BASE_TX_DELAY_RESET            0x0000000Au

/* -----------------------------------------------------------------------------
 * Forwarding block
 * -----------------------------------------------------------------------------
 * PORT_VLAN and PORT_CLASS repeat for ports 0 to NUM_PORTS (the CPU port
 * included) at offset + port x stride.
 */
#define ARN_FORWARD_STATUS_OFFSET               0x000u
#define ARN_FORWARD_STATUS_RESET                0x00000001u
#define ARN_FORWARD_AGE_PERIOD_OFFSET           0x004u
#define ARN_FORWARD_AGE_PERIOD_RESET            0x001F6EA1u
#define ARN_FORWARD_TRAP_MASK_OFFSET            0x008u
#define ARN_FORWARD_TRAP_MASK_RESET             0x0000FFFFu
#define ARN_FORWARD_TRAP_CTRL_OFFSET            0x00Cu
#define ARN_FORWARD_TRAP_CTRL_RESET             0x00000002u
#define ARN_FORWARD_LEARN_FULL_OFFSET           0x010u
#define ARN_FORWARD_LEARN_FULL_RESET            0x00000000u
#define ARN_FORWARD_VLAN_DROP_OFFSET            0x014u
#define ARN_FORWARD_VLAN_DROP_RESET             0x00000000u
#define ARN_FORWARD_LEARN_OVERFLOW_OFFSET       0x018u
#define ARN_FORWARD_LEARN_OVERFLOW_RESET        0x00000000u
#define ARN_FORWARD_PORT_STRIDE                 0x010u
#define ARN_FORWARD_PORT_VLAN_OFFSET            0x100u
#define ARN_FORWARD_PORT_VLAN_RESET             0x00010001u
#define ARN_FORWARD_PORT_CLASS_OFFSET           0x104u
#define ARN_FORWARD_PORT_CLASS_RESET            0x76543210u
#define ARN_FORWARD_VLAN_INDEX_OFFSET           0x200u
#define ARN_FORWARD_VLAN_INDEX_RESET            0x00000000u
#define ARN_FORWARD_VLAN_MEMBER_OFFSET          0x204u
#define ARN_FORWARD_VLAN_MEMBER_RESET           0x00000000u
#define ARN_FORWARD_VLAN_UNTAGGED_OFFSET        0x208u
#define ARN_FORWARD_VLAN_UNTAGGED_RESET         0x00000000u
#define ARN_FORWARD_VLAN_LEARN_OFFSET           0x20Cu
#define ARN_FORWARD_VLAN_LEARN_RESET            0x00000000u
#define ARN_FORWARD_VLAN_CMD_OFFSET             0x210u
#define ARN_FORWARD_VLAN_CMD_RESET              0x00000000u
#define ARN_FORWARD_FDB_MAC_LO_OFFSET           0x300u
#define ARN_FORWARD_FDB_MAC_LO_RESET            0x00000000u
#define ARN_FORWARD_FDB_MAC_HI_OFFSET           0x304u
#define ARN_FORWARD_FDB_MAC_HI_RESET            0x00000000u
#define ARN_FORWARD_FDB_ENTRY_OFFSET            0x308u
#define ARN_FORWARD_FDB_ENTRY_RESET             0x00000000u
#define ARN_FORWARD_FDB_INDEX_OFFSET            0x30Cu
#define ARN_FORWARD_FDB_INDEX_RESET             0x00000000u
#define ARN_FORWARD_FDB_CMD_OFFSET              0x310u
#define ARN_FORWARD_FDB_CMD_RESET               0x00000000u
#define ARN_FORWARD_SID_MAC_LO_OFFSET           0x400u
#define ARN_FORWARD_SID_MAC_LO_RESET            0x00000000u
#define ARN_FORWARD_SID_MAC_HI_OFFSET           0x404u
#define ARN_FORWARD_SID_MAC_HI_RESET            0x00000000u
#define ARN_FORWARD_SID_HANDLE_OFFSET           0x408u
#define ARN_FORWARD_SID_HANDLE_RESET            0x00000000u
#define ARN_FORWARD_SID_INDEX_OFFSET            0x40Cu
#define ARN_FORWARD_SID_INDEX_RESET             0x00000000u
#define ARN_FORWARD_SID_CMD_OFFSET              0x410u
#define ARN_FORWARD_SID_CMD_RESET               0x00000000u
#define ARN_FORWARD_SID_REFUSED_OFFSET          0x414u
#define ARN_FORWARD_SID_REFUSED_RESET           0x00000000u
#define ARN_FORWARD_STREAM_COMMIT_OFFSET        0x418u
#define ARN_FORWARD_STREAM_COMMIT_RESET         0x00000000u
#define ARN_FORWARD_SF_INDEX_OFFSET             0x500u
#define ARN_FORWARD_SF_INDEX_RESET              0x00000000u
#define ARN_FORWARD_SF_GATE_OFFSET              0x504u
#define ARN_FORWARD_SF_GATE_RESET               0x00000000u
#define ARN_FORWARD_SF_METER_OFFSET             0x508u
#define ARN_FORWARD_SF_METER_RESET              0x00000000u
#define ARN_FORWARD_SF_SDU_OFFSET               0x50Cu
#define ARN_FORWARD_SF_SDU_RESET                0x00000000u
#define ARN_FORWARD_SF_FRER_OFFSET              0x510u
#define ARN_FORWARD_SF_FRER_RESET               0x00000000u
#define ARN_FORWARD_SF_SPLIT_OFFSET             0x514u
#define ARN_FORWARD_SF_SPLIT_RESET              0x00000000u
#define ARN_FORWARD_SF_RTAG_OFFSET              0x518u
#define ARN_FORWARD_SF_RTAG_RESET               0x00000000u
#define ARN_FORWARD_SF_CMD_OFFSET               0x51Cu
#define ARN_FORWARD_SF_CMD_RESET                0x00000000u

/* stream table commands and status bits */
#define ARN_FORWARD_SID_CMD_INSERT              0x1u
#define ARN_FORWARD_SID_CMD_DELETE              0x2u
#define ARN_FORWARD_SID_CMD_LOOKUP              0x3u
#define ARN_FORWARD_SID_STATUS_BUSY             0x1u
#define ARN_FORWARD_SID_STATUS_DONE             0x2u
#define ARN_FORWARD_SID_STATUS_FOUND            0x4u
#define ARN_FORWARD_SID_STATUS_FULL             0x8u
#define ARN_FORWARD_SF_CMD_READ                 0x1u
#define ARN_FORWARD_SF_CMD_WRITE                0x2u

/* -----------------------------------------------------------------------------
 * Stream filtering block
 * -----------------------------------------------------------------------------
 * The bit-vector registers repeat at offset + word x stride, 32 meters, gates
 * or stream handles a word.
 */
#define ARN_STREAM_FILTERING_MIN_INTERVAL_OFFSET0x000u
#define ARN_STREAM_FILTERING_MIN_INTERVAL_RESET 0x000003E8u
#define ARN_STREAM_FILTERING_POOL_SIZE_OFFSET   0x004u
#define ARN_STREAM_FILTERING_POOL_SIZE_RESET    0x00000400u
#define ARN_STREAM_FILTERING_GATE_INDEX_OFFSET  0x100u
#define ARN_STREAM_FILTERING_GATE_INDEX_RESET   0x00000000u
#define ARN_STREAM_FILTERING_GATE_CTRL_OFFSET   0x104u
#define ARN_STREAM_FILTERING_GATE_CTRL_RESET    0x00000001u
#define ARN_STREAM_FILTERING_GATE_LIST_OFFSET   0x108u
#define ARN_STREAM_FILTERING_GATE_LIST_RESET    0x00000000u
#define ARN_STREAM_FILTERING_GATE_CYCLE_TIME_OFFSET0x10Cu
#define ARN_STREAM_FILTERING_GATE_CYCLE_TIME_RESET0x00000000u
#define ARN_STREAM_FILTERING_GATE_CYCLE_EXT_OFFSET0x110u
#define ARN_STREAM_FILTERING_GATE_CYCLE_EXT_RESET0x00000000u
#define ARN_STREAM_FILTERING_GATE_BASE_NS_OFFSET0x114u
#define ARN_STREAM_FILTERING_GATE_BASE_NS_RESET 0x00000000u
#define ARN_STREAM_FILTERING_GATE_BASE_SEC_LOW_OFFSET0x118u
#define ARN_STREAM_FILTERING_GATE_BASE_SEC_LOW_RESET0x00000000u
#define ARN_STREAM_FILTERING_GATE_BASE_SEC_HIGH_OFFSET0x11Cu
#define ARN_STREAM_FILTERING_GATE_BASE_SEC_HIGH_RESET0x00000000u
#define ARN_STREAM_FILTERING_GATE_CMD_OFFSET    0x120u
#define ARN_STREAM_FILTERING_GATE_CMD_RESET     0x00000000u
#define ARN_STREAM_FILTERING_GATE_OPER_OFFSET   0x124u
#define ARN_STREAM_FILTERING_GATE_OPER_RESET    0x00000000u
#define ARN_STREAM_FILTERING_POOL_INDEX_OFFSET  0x200u
#define ARN_STREAM_FILTERING_POOL_INDEX_RESET   0x00000000u
#define ARN_STREAM_FILTERING_POOL_STATE_OFFSET  0x204u
#define ARN_STREAM_FILTERING_POOL_STATE_RESET   0x00000000u
#define ARN_STREAM_FILTERING_POOL_INTERVAL_OFFSET0x208u
#define ARN_STREAM_FILTERING_POOL_INTERVAL_RESET0x00000000u
#define ARN_STREAM_FILTERING_POOL_CMD_OFFSET    0x20Cu
#define ARN_STREAM_FILTERING_POOL_CMD_RESET     0x00000000u
#define ARN_STREAM_FILTERING_METER_INDEX_OFFSET 0x300u
#define ARN_STREAM_FILTERING_METER_INDEX_RESET  0x00000000u
#define ARN_STREAM_FILTERING_METER_CIR_OFFSET   0x304u
#define ARN_STREAM_FILTERING_METER_CIR_RESET    0x00000000u
#define ARN_STREAM_FILTERING_METER_CBS_OFFSET   0x308u
#define ARN_STREAM_FILTERING_METER_CBS_RESET    0x00000000u
#define ARN_STREAM_FILTERING_METER_EIR_OFFSET   0x30Cu
#define ARN_STREAM_FILTERING_METER_EIR_RESET    0x00000000u
#define ARN_STREAM_FILTERING_METER_EBS_OFFSET   0x310u
#define ARN_STREAM_FILTERING_METER_EBS_RESET    0x00000000u
#define ARN_STREAM_FILTERING_METER_CTRL_OFFSET  0x314u
#define ARN_STREAM_FILTERING_METER_CTRL_RESET   0x00000000u
#define ARN_STREAM_FILTERING_METER_CMD_OFFSET   0x318u
#define ARN_STREAM_FILTERING_METER_CMD_RESET    0x00000000u
#define ARN_STREAM_FILTERING_METER_MARK_RED_OFFSET0x400u
#define ARN_STREAM_FILTERING_METER_MARK_RED_RESET0x00000000u
#define ARN_STREAM_FILTERING_GATE_INVALID_RX_ENABLE_OFFSET0x600u
#define ARN_STREAM_FILTERING_GATE_INVALID_RX_ENABLE_RESET0x00000000u
#define ARN_STREAM_FILTERING_GATE_CLOSED_INVALID_RX_OFFSET0x680u
#define ARN_STREAM_FILTERING_GATE_CLOSED_INVALID_RX_RESET0x00000000u
#define ARN_STREAM_FILTERING_STREAM_BLOCKED_OFFSET0x800u
#define ARN_STREAM_FILTERING_STREAM_BLOCKED_RESET0x00000000u
#define ARN_STREAM_FILTERING_WORD_STRIDE        0x004u

/* gate, pool and meter window commands and status bits */
#define ARN_STREAM_FILTERING_CMD_READ           0x1u
#define ARN_STREAM_FILTERING_CMD_WRITE          0x2u
#define ARN_STREAM_FILTERING_CMD_COMMIT         0x3u
#define ARN_STREAM_FILTERING_STATUS_BUSY        0x1u
#define ARN_STREAM_FILTERING_STATUS_DONE        0x2u
#define ARN_STREAM_FILTERING_STATUS_REFUSED     0x4u

/* METER_CTRL bits */
#define ARN_STREAM_FILTERING_METER_COUPLING     0x1u
#define ARN_STREAM_FILTERING_METER_COLOR_AWARE  0x2u
#define ARN_STREAM_FILTERING_METER_DROP_YELLOW  0x4u
#define ARN_STREAM_FILTERING_METER_MARK_RED     0x8u

/* -----------------------------------------------------------------------------
 * Buffer manager block
 * -----------------------------------------------------------------------------
 * SHARED_POOL, DESC_POOL and BANK_FREE reset to values that depend on the
 * build and the reservations, so they have no reset define here.
 */
#define ARN_BUFFER_MANAGER_STATUS_OFFSET                   0x000u
#define ARN_BUFFER_MANAGER_STATUS_RESET                    0x00000000u
#define ARN_BUFFER_MANAGER_THRESHOLD_SHIFT_OFFSET          0x004u
#define ARN_BUFFER_MANAGER_THRESHOLD_SHIFT_RESET           0x00000000u
#define ARN_BUFFER_MANAGER_SHARED_POOL_OFFSET              0x008u
#define ARN_BUFFER_MANAGER_SHARED_USED_OFFSET              0x00Cu
#define ARN_BUFFER_MANAGER_SHARED_USED_RESET               0x00000000u
#define ARN_BUFFER_MANAGER_RELEASE_PENDING_OFFSET          0x010u
#define ARN_BUFFER_MANAGER_RELEASE_PENDING_RESET           0x00000000u
#define ARN_BUFFER_MANAGER_DESC_POOL_OFFSET                0x014u
#define ARN_BUFFER_MANAGER_DESC_SHARED_USED_OFFSET         0x018u
#define ARN_BUFFER_MANAGER_DESC_SHARED_USED_RESET          0x00000000u
#define ARN_BUFFER_MANAGER_FRAME_PORT_LIMIT_OFFSET         0x01Cu
#define ARN_BUFFER_MANAGER_FRAME_PORT_LIMIT_RESET          0x0000000Au
#define ARN_BUFFER_MANAGER_BANK_FREE_OFFSET                0x020u
#define ARN_BUFFER_MANAGER_BANK_FREE_STRIDE                0x004u
#define ARN_BUFFER_MANAGER_QUEUE_INDEX_OFFSET              0x040u
#define ARN_BUFFER_MANAGER_QUEUE_INDEX_RESET               0x00000000u
#define ARN_BUFFER_MANAGER_QUEUE_CELL_RESERVE_OFFSET       0x044u
#define ARN_BUFFER_MANAGER_QUEUE_CELL_RESERVE_RESET        0x00000010u
#define ARN_BUFFER_MANAGER_QUEUE_DESC_RESERVE_OFFSET       0x048u
#define ARN_BUFFER_MANAGER_QUEUE_DESC_RESERVE_RESET        0x00000004u
#define ARN_BUFFER_MANAGER_QUEUE_CELL_RESERVED_USED_OFFSET 0x04Cu
#define ARN_BUFFER_MANAGER_QUEUE_CELL_RESERVED_USED_RESET  0x00000000u
#define ARN_BUFFER_MANAGER_QUEUE_CELL_SHARED_USED_OFFSET   0x050u
#define ARN_BUFFER_MANAGER_QUEUE_CELL_SHARED_USED_RESET    0x00000000u
#define ARN_BUFFER_MANAGER_QUEUE_DESC_RESERVED_USED_OFFSET 0x054u
#define ARN_BUFFER_MANAGER_QUEUE_DESC_RESERVED_USED_RESET  0x00000000u
#define ARN_BUFFER_MANAGER_QUEUE_DESC_SHARED_USED_OFFSET   0x058u
#define ARN_BUFFER_MANAGER_QUEUE_DESC_SHARED_USED_RESET    0x00000000u
#define ARN_BUFFER_MANAGER_CHANNEL_ALLOWANCE_OFFSET        0x100u
#define ARN_BUFFER_MANAGER_CHANNEL_ALLOWANCE_STRIDE        0x004u
#define ARN_BUFFER_MANAGER_CHANNEL_ALLOWANCE_RESET         0x00000120u
#define ARN_BUFFER_MANAGER_CHANNEL_INFLIGHT_OFFSET         0x200u
#define ARN_BUFFER_MANAGER_CHANNEL_INFLIGHT_STRIDE         0x004u
#define ARN_BUFFER_MANAGER_CHANNEL_INFLIGHT_RESET          0x00000000u

/* -----------------------------------------------------------------------------
 * Queue manager block
 * -----------------------------------------------------------------------------
 * PARAMS resets to build values and has no reset define here.
 */
#define ARN_QUEUE_MANAGER_PRIORITY_MASK_OFFSET  0x0000u
#define ARN_QUEUE_MANAGER_PRIORITY_MASK_RESET   0x000000C0u
#define ARN_QUEUE_MANAGER_STATUS_OFFSET         0x0004u
#define ARN_QUEUE_MANAGER_STATUS_RESET          0x00000000u
#define ARN_QUEUE_MANAGER_ERRORS_OFFSET         0x0008u
#define ARN_QUEUE_MANAGER_ERRORS_RESET          0x00000000u
#define ARN_QUEUE_MANAGER_FREE_DESC_OFFSET      0x000Cu
#define ARN_QUEUE_MANAGER_FREE_DESC_RESET       0x00000000u
#define ARN_QUEUE_MANAGER_FIFO_LEVEL_OFFSET     0x0010u
#define ARN_QUEUE_MANAGER_FIFO_LEVEL_RESET      0x00000000u
#define ARN_QUEUE_MANAGER_FIFO_PEAK_OFFSET      0x0014u
#define ARN_QUEUE_MANAGER_FIFO_PEAK_RESET       0x00000000u
#define ARN_QUEUE_MANAGER_PARAMS_OFFSET         0x0018u
#define ARN_QUEUE_MANAGER_QUEUE_COUNT_OFFSET    0x1000u
#define ARN_QUEUE_MANAGER_QUEUE_COUNT_STRIDE    0x0004u
#define ARN_QUEUE_MANAGER_QUEUE_COUNT_RESET     0x00000000u

/* -----------------------------------------------------------------------------
 * Egress scheduler block, one per port at ARN_EGRESS_SCHEDULER_BASE +
 * port x ARN_PORT_STRIDE
 * -----------------------------------------------------------------------------
 * Per-class registers repeat at offset + class x stride. LATENCY_SPREAD
 * resets to a value of the build's port count, given here for the default
 * build (Egress Scheduler, section 6.2.3).
 */
#define ARN_EGRESS_SCHEDULER_CLASS_MODE_OFFSET                  0x000u
#define ARN_EGRESS_SCHEDULER_CLASS_MODE_RESET                   0x00000000u
#define ARN_EGRESS_SCHEDULER_PMAC_MASK_OFFSET                   0x004u
#define ARN_EGRESS_SCHEDULER_PMAC_MASK_RESET                    0x00000000u
#define ARN_EGRESS_SCHEDULER_LINE_RATE_OFFSET                   0x008u
#define ARN_EGRESS_SCHEDULER_LINE_RATE_RESET                    0x0002C71Cu
#define ARN_EGRESS_SCHEDULER_SELECT_LEAD_OFFSET                 0x00Cu
#define ARN_EGRESS_SCHEDULER_SELECT_LEAD_RESET                  0x000000C0u
#define ARN_EGRESS_SCHEDULER_GUARD_BAND_OFFSET                  0x010u
#define ARN_EGRESS_SCHEDULER_GUARD_BAND_RESET                   0x00000000u
#define ARN_EGRESS_SCHEDULER_ADMIN_GATE_OFFSET                  0x014u
#define ARN_EGRESS_SCHEDULER_ADMIN_GATE_RESET                   0x000000FFu
#define ARN_EGRESS_SCHEDULER_WIRE_OVERHEAD_OFFSET               0x018u
#define ARN_EGRESS_SCHEDULER_WIRE_OVERHEAD_RESET                0x00000018u
#define ARN_EGRESS_SCHEDULER_STATUS_OFFSET                      0x01Cu
#define ARN_EGRESS_SCHEDULER_STATUS_RESET                       0x00000000u
#define ARN_EGRESS_SCHEDULER_CLASS_STRIDE                       0x004u
#define ARN_EGRESS_SCHEDULER_QUANTUM_OFFSET                     0x020u
#define ARN_EGRESS_SCHEDULER_QUANTUM_RESET                      0x00002400u
#define ARN_EGRESS_SCHEDULER_IDLE_SLOPE_OFFSET                  0x040u
#define ARN_EGRESS_SCHEDULER_IDLE_SLOPE_RESET                   0x00000000u
#define ARN_EGRESS_SCHEDULER_MAX_SDU_OFFSET                     0x060u
#define ARN_EGRESS_SCHEDULER_MAX_SDU_RESET                      0x00002406u
#define ARN_EGRESS_SCHEDULER_CREDIT_OFFSET                      0x080u
#define ARN_EGRESS_SCHEDULER_CREDIT_RESET                       0x00000000u
#define ARN_EGRESS_SCHEDULER_DEFICIT_OFFSET                     0x0A0u
#define ARN_EGRESS_SCHEDULER_DEFICIT_RESET                      0x00000000u
#define ARN_EGRESS_SCHEDULER_SDU_DROPS_OFFSET                   0x0C0u
#define ARN_EGRESS_SCHEDULER_SDU_DROPS_RESET                    0x00000000u
#define ARN_EGRESS_SCHEDULER_HI_CREDIT_OFFSET                   0x0E0u
#define ARN_EGRESS_SCHEDULER_HI_CREDIT_RESET                    0x007FFFFFu
#define ARN_EGRESS_SCHEDULER_LO_CREDIT_OFFSET                   0x100u
#define ARN_EGRESS_SCHEDULER_LO_CREDIT_RESET                    0x007FFFFFu
#define ARN_EGRESS_SCHEDULER_GATE_ENABLED_OFFSET                0x200u
#define ARN_EGRESS_SCHEDULER_GATE_ENABLED_RESET                 0x00000000u
#define ARN_EGRESS_SCHEDULER_CONFIG_CHANGE_OFFSET               0x204u
#define ARN_EGRESS_SCHEDULER_CONFIG_CHANGE_RESET                0x00000000u
#define ARN_EGRESS_SCHEDULER_GATE_STATUS_OFFSET                 0x208u
#define ARN_EGRESS_SCHEDULER_GATE_STATUS_RESET                  0x00000000u
#define ARN_EGRESS_SCHEDULER_CONFIG_CHANGE_ERROR_OFFSET         0x20Cu
#define ARN_EGRESS_SCHEDULER_CONFIG_CHANGE_ERROR_RESET          0x00000000u
#define ARN_EGRESS_SCHEDULER_ADMIN_BASE_SEC_HIGH_OFFSET         0x210u
#define ARN_EGRESS_SCHEDULER_ADMIN_BASE_SEC_HIGH_RESET          0x00000000u
#define ARN_EGRESS_SCHEDULER_ADMIN_BASE_SEC_LOW_OFFSET          0x214u
#define ARN_EGRESS_SCHEDULER_ADMIN_BASE_SEC_LOW_RESET           0x00000000u
#define ARN_EGRESS_SCHEDULER_ADMIN_BASE_NS_OFFSET               0x218u
#define ARN_EGRESS_SCHEDULER_ADMIN_BASE_NS_RESET                0x00000000u
#define ARN_EGRESS_SCHEDULER_ADMIN_CYCLE_TIME_OFFSET            0x21Cu
#define ARN_EGRESS_SCHEDULER_ADMIN_CYCLE_TIME_RESET             0x000F4240u
#define ARN_EGRESS_SCHEDULER_ADMIN_CYCLE_EXTENSION_OFFSET       0x220u
#define ARN_EGRESS_SCHEDULER_ADMIN_CYCLE_EXTENSION_RESET        0x00000000u
#define ARN_EGRESS_SCHEDULER_ADMIN_LIST_LENGTH_OFFSET           0x224u
#define ARN_EGRESS_SCHEDULER_ADMIN_LIST_LENGTH_RESET            0x00000000u
#define ARN_EGRESS_SCHEDULER_CONFIG_CHANGE_TIME_SEC_HIGH_OFFSET 0x228u
#define ARN_EGRESS_SCHEDULER_CONFIG_CHANGE_TIME_SEC_HIGH_RESET  0x00000000u
#define ARN_EGRESS_SCHEDULER_CONFIG_CHANGE_TIME_SEC_LOW_OFFSET  0x22Cu
#define ARN_EGRESS_SCHEDULER_CONFIG_CHANGE_TIME_SEC_LOW_RESET   0x00000000u
#define ARN_EGRESS_SCHEDULER_CONFIG_CHANGE_TIME_NS_OFFSET       0x230u
#define ARN_EGRESS_SCHEDULER_CONFIG_CHANGE_TIME_NS_RESET        0x00000000u
#define ARN_EGRESS_SCHEDULER_OPER_GATE_STATES_OFFSET            0x234u
#define ARN_EGRESS_SCHEDULER_OPER_GATE_STATES_RESET             0x000000FFu
#define ARN_EGRESS_SCHEDULER_OPER_LIST_LENGTH_OFFSET            0x238u
#define ARN_EGRESS_SCHEDULER_OPER_LIST_LENGTH_RESET             0x00000000u
#define ARN_EGRESS_SCHEDULER_OPER_CYCLE_TIME_OFFSET             0x23Cu
#define ARN_EGRESS_SCHEDULER_OPER_CYCLE_TIME_RESET              0x00000000u
#define ARN_EGRESS_SCHEDULER_OPER_CYCLE_EXTENSION_OFFSET        0x240u
#define ARN_EGRESS_SCHEDULER_OPER_CYCLE_EXTENSION_RESET         0x00000000u
#define ARN_EGRESS_SCHEDULER_OPER_BASE_SEC_HIGH_OFFSET          0x244u
#define ARN_EGRESS_SCHEDULER_OPER_BASE_SEC_HIGH_RESET           0x00000000u
#define ARN_EGRESS_SCHEDULER_OPER_BASE_SEC_LOW_OFFSET           0x248u
#define ARN_EGRESS_SCHEDULER_OPER_BASE_SEC_LOW_RESET            0x00000000u
#define ARN_EGRESS_SCHEDULER_OPER_BASE_NS_OFFSET                0x24Cu
#define ARN_EGRESS_SCHEDULER_OPER_BASE_NS_RESET                 0x00000000u
#define ARN_EGRESS_SCHEDULER_CURRENT_TIME_SEC_HIGH_OFFSET       0x250u
#define ARN_EGRESS_SCHEDULER_CURRENT_TIME_SEC_LOW_OFFSET        0x254u
#define ARN_EGRESS_SCHEDULER_CURRENT_TIME_NS_OFFSET             0x258u
#define ARN_EGRESS_SCHEDULER_MIN_LATENCY_OFFSET                 0x260u
#define ARN_EGRESS_SCHEDULER_MIN_LATENCY_RESET                  0x00000038u
#define ARN_EGRESS_SCHEDULER_LATENCY_SPREAD_OFFSET              0x264u
#define ARN_EGRESS_SCHEDULER_LATENCY_SPREAD_RESET               0x000000D1u
#define ARN_EGRESS_SCHEDULER_HOLD_ADVANCE_OFFSET                0x268u
#define ARN_EGRESS_SCHEDULER_HOLD_ADVANCE_RESET                 0x0000008Eu
#define ARN_EGRESS_SCHEDULER_HOLD_ADVANCE_MAX                   0x00000200u
#define ARN_EGRESS_SCHEDULER_BYTE_TIME_OFFSET                   0x26Cu
#define ARN_EGRESS_SCHEDULER_BYTE_TIME_RESET                    0x0000CCCDu
#define ARN_EGRESS_SCHEDULER_OPEN_LEAD_OFFSET                   0x270u
#define ARN_EGRESS_SCHEDULER_OPEN_LEAD_RESET                    0x00000017u
/* List windows: the RAMs are not reset, so the entries have no reset value. */
#define ARN_EGRESS_SCHEDULER_ADMIN_ENTRY_GATES_OFFSET           0x1000u
#define ARN_EGRESS_SCHEDULER_ADMIN_ENTRY_INTERVAL_OFFSET        0x1004u
#define ARN_EGRESS_SCHEDULER_OPER_ENTRY_GATES_OFFSET            0x1800u
#define ARN_EGRESS_SCHEDULER_OPER_ENTRY_INTERVAL_OFFSET         0x1804u
#define ARN_EGRESS_SCHEDULER_ENTRY_STRIDE                       0x008u
#define ARN_EGRESS_SCHEDULER_LIST_ENTRIES                       256u

/* -----------------------------------------------------------------------------
 * Port MAC block, one per port at ARN_PORT_MAC_BASE + port x ARN_PORT_STRIDE
 * -----------------------------------------------------------------------------
 */
#define ARN_PORT_MAC_CONTROL_OFFSET             0x00u
#define ARN_PORT_MAC_CONTROL_RESET              0x00000003u
#define ARN_PORT_MAC_MAX_FRAME_OFFSET           0x04u
#define ARN_PORT_MAC_MAX_FRAME_RESET            0x00002400u
#define ARN_PORT_MAC_TX_THRESHOLD_OFFSET        0x08u
#define ARN_PORT_MAC_TX_THRESHOLD_RESET         0x00000004u
#define ARN_PORT_MAC_STATUS_OFFSET              0x0Cu
#define ARN_PORT_MAC_STATUS_RESET               0x00000000u
#define ARN_PORT_MAC_RX_PORT_DROPS_OFFSET       0x10u
#define ARN_PORT_MAC_RX_PORT_DROPS_RESET        0x00000000u
#define ARN_PORT_MAC_TX_STAMP_LOST_OFFSET       0x14u
#define ARN_PORT_MAC_TX_STAMP_LOST_RESET        0x00000000u
#define ARN_PORT_MAC_MM_CONTROL_OFFSET          0x18u
#define ARN_PORT_MAC_MM_CONTROL_RESET           0x00000000u
#define ARN_PORT_MAC_MM_VERIFY_OFFSET           0x1Cu
#define ARN_PORT_MAC_MM_VERIFY_RESET            0x0000030Au
#define ARN_PORT_MAC_MM_STATUS_OFFSET           0x20u
#define ARN_PORT_MAC_MM_STATUS_RESET            0x00000001u
#define ARN_PORT_MAC_MM_FRAG_TX_OFFSET          0x24u
#define ARN_PORT_MAC_MM_FRAG_TX_RESET           0x00000000u
#define ARN_PORT_MAC_MM_HOLD_OFFSET             0x28u
#define ARN_PORT_MAC_MM_HOLD_RESET              0x00000000u
#define ARN_PORT_MAC_MM_ASS_ERROR_OFFSET        0x2Cu
#define ARN_PORT_MAC_MM_ASS_ERROR_RESET         0x00000000u
#define ARN_PORT_MAC_MM_SMD_ERROR_OFFSET        0x30u
#define ARN_PORT_MAC_MM_SMD_ERROR_RESET         0x00000000u
#define ARN_PORT_MAC_MM_ASS_OK_OFFSET           0x34u
#define ARN_PORT_MAC_MM_ASS_OK_RESET            0x00000000u
#define ARN_PORT_MAC_MM_FRAG_RX_OFFSET          0x38u
#define ARN_PORT_MAC_MM_FRAG_RX_RESET           0x00000000u
#define ARN_PORT_MAC_TX_UNDERRUNS_OFFSET        0x3Cu
#define ARN_PORT_MAC_TX_UNDERRUNS_RESET         0x00000000u

#endif
