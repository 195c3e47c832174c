#ifndef BCP_REGS_H
#define BCP_REGS_H

#include <stdint.h>

/* byte addresses; every register is 32 bits wide and word aligned */

/* access responses */
#define BCP_RESP_OKAY 0x0u
#define BCP_RESP_SLVERR 0x2u

/* control */
#define BCP_CTRL_BASE 0x00000u

#define BCP_ID 0x00000u
#define BCP_ID_RESET 0x42435031u

#define BCP_VERSION 0x00004u
#define BCP_VERSION_RESET 0x00010400u

#define BCP_CONTROL 0x00008u
#define BCP_CONTROL_RESET 0x0u
#define BCP_CONTROL_TIMING_RESYNC (1u << 0)

#define BCP_STATUS 0x0000Cu
#define BCP_STATUS_RESET 0x0u
#define BCP_STATUS_PHASE_SET (1u << 0)
#define BCP_STATUS_COMMIT_ARMED (1u << 1)
#define BCP_STATUS_COMMIT_PENDING (1u << 2)
#define BCP_STATUS_READOUT_BUSY (1u << 3)

#define BCP_BUNCH 0x00010u
#define BCP_BUNCH_RESET 0x0u
#define BCP_BUNCH_MASK 0x00000FFFu

#define BCP_EVENT 0x00014u
#define BCP_EVENT_RESET 0x0u
#define BCP_EVENT_MASK 0x00FFFFFFu

#define BCP_TIMING_ERRORS 0x00018u
#define BCP_TIMING_ERRORS_RESET 0x0u
#define BCP_TIMING_ERRORS_MASK 0x0000FFFFu

#define BCP_LINK_RESYNC 0x0001Cu
#define BCP_LINK_RESYNC_RESET 0x0u
#define BCP_LINK_RESYNC_MASK 0x00FFFFFFu

#define BCP_COMMIT_TARGET 0x00020u
#define BCP_COMMIT_TARGET_RESET 0x0u
#define BCP_COMMIT_TARGET_MASK 0x00000FFFu

#define BCP_COMMIT_CTRL 0x00024u
#define BCP_COMMIT_CTRL_RESET 0x0u
#define BCP_COMMIT_CTRL_ARM (1u << 0)
#define BCP_COMMIT_CTRL_CANCEL (1u << 1)

#define BCP_COMMIT_STATUS 0x00028u
#define BCP_COMMIT_STATUS_RESET 0x0u
#define BCP_COMMIT_STATUS_ARMED (1u << 0)
#define BCP_COMMIT_STATUS_PENDING (1u << 1)
#define BCP_COMMIT_STATUS_DONE_SHIFT 8u
#define BCP_COMMIT_STATUS_DONE_MASK 0x0000FF00u

#define BCP_ERROR_STATUS 0x0002Cu
#define BCP_ERROR_STATUS_RESET 0x0u
#define BCP_ERROR_TIMING (1u << 0)
#define BCP_ERROR_RECEIVER (1u << 1)
#define BCP_ERROR_ALIGNER (1u << 2)
#define BCP_ERROR_TRUNCATED (1u << 3)
#define BCP_ERROR_LOST_ACCEPT (1u << 4)
#define BCP_ERROR_LINK_SHIFT 16u
#define BCP_ERROR_LINK_MASK 0x0FFF0000u
#define BCP_ERROR_LINK(i) (1u << (BCP_ERROR_LINK_SHIFT + (unsigned)(i)))
#define BCP_ERROR_ALL 0x0FFF001Fu

#define BCP_IRQ_ENABLE 0x00030u
#define BCP_IRQ_ENABLE_RESET 0x0u

#define BCP_ACCEPT_COUNT 0x00034u
#define BCP_ACCEPT_COUNT_RESET 0x0u

#define BCP_SCRATCH 0x0003Cu
#define BCP_SCRATCH_RESET 0x0u

#define BCP_STRIP_ERROR_STATUS 0x00040u
#define BCP_STRIP_ERROR_STATUS_RESET 0x0u
#define BCP_STRIP_ERROR_MASK 0x000003FFu
#define BCP_STRIP_ERROR_LINK(j) (1u << (unsigned)(j))
#define BCP_SIDE_ERROR_MASK 0x00000C00u
#define BCP_SIDE_ERROR_INPUT(k) (1u << (10u + (unsigned)(k)))

#define BCP_STRIP_IRQ_ENABLE 0x00044u
#define BCP_STRIP_IRQ_ENABLE_RESET 0x0u

/* timing constants; links 0 to 11 carry towers, links 12 to 21 strips, 22 and 23 side frames */
#define BCP_NUM_LINKS 12u
#define BCP_NUM_STRIP_LINKS 10u
#define BCP_NUM_SIDE_LINKS 2u
#define BCP_NUM_ALL_LINKS 24u
#define BCP_FIRST_STRIP_LINK 12u
#define BCP_FIRST_SIDE_LINK 22u
#define BCP_BUNCH_LAST 3563u
#define BCP_COMMIT_MIN_AHEAD 2u

/* receiver of link i */
#define BCP_RX_BASE 0x01000u
#define BCP_RX_STRIDE 0x40u

#define BCP_RX_STATUS_OFFSET 0x00u
#define BCP_RX_STATUS_RESET 0x0u
#define BCP_RX_STATUS_LOCKED (1u << 0)
#define BCP_RX_STATUS_EXPECTED_VALID (1u << 1)
#define BCP_RX_STATUS_EXPECTED_SHIFT 16u
#define BCP_RX_STATUS_EXPECTED_MASK 0x0FFF0000u

#define BCP_RX_CRC_ERRORS_OFFSET 0x04u
#define BCP_RX_CRC_ERRORS_RESET 0x0u
#define BCP_RX_BCN_ERRORS_OFFSET 0x08u
#define BCP_RX_BCN_ERRORS_RESET 0x0u
#define BCP_RX_LOCK_LOSSES_OFFSET 0x0Cu
#define BCP_RX_LOCK_LOSSES_RESET 0x0u
#define BCP_RX_COUNTER_MASK 0x0000FFFFu
#define BCP_RX_CLEAR_OFFSET 0x10u
#define BCP_RX_CLEAR_RESET 0x0u

static inline uint32_t bcp_rx_reg(unsigned link, uint32_t offset)
{
    return BCP_RX_BASE + BCP_RX_STRIDE * link + offset;
}

/* aligner */
#define BCP_ALIGN_BASE 0x02000u

#define BCP_LATENCY 0x02000u
#define BCP_LATENCY_RESET 40u
#define BCP_LATENCY_MASK 0x000000FFu
#define BCP_LATENCY_MIN 8u
#define BCP_LATENCY_MAX 255u

#define BCP_SKEW_LIMIT 0x02004u
#define BCP_SKEW_LIMIT_RESET 64u
#define BCP_SKEW_LIMIT_MASK 0x0000007Fu
#define BCP_SKEW_LIMIT_MAX 64u

#define BCP_ALIGN_STATUS 0x02008u
#define BCP_ALIGN_STATUS_RESET 0x00004028u
#define BCP_ALIGN_STATUS_LATENCY_MASK 0x000000FFu
#define BCP_ALIGN_STATUS_SKEW_SHIFT 8u
#define BCP_ALIGN_STATUS_SKEW_MASK 0x00007F00u
#define BCP_ALIGN_STATUS_RELEASING (1u << 16)
#define BCP_ALIGN_STATUS_STRIP_SHIFT 20u
#define BCP_ALIGN_STATUS_STRIP_MASK 0x3FF00000u

#define BCP_STRIP_ENABLE 0x02010u
#define BCP_STRIP_ENABLE_RESET 0x0u
#define BCP_STRIP_ENABLE_MASK 0x000003FFu
#define BCP_STRIP_ENABLE_LINK(j) (1u << (unsigned)(j))

#define BCP_ALIGN_LINK_BASE 0x02100u
#define BCP_ALIGN_LINK_STRIDE 0x20u
#define BCP_TAG_ERRORS_OFFSET 0x00u
#define BCP_UNDERFLOWS_OFFSET 0x04u
#define BCP_OVERFLOWS_OFFSET 0x08u
#define BCP_ABORTS_OFFSET 0x0Cu
#define BCP_ALIGN_CLEAR_OFFSET 0x10u
#define BCP_ALIGN_COUNTER_RESET 0x0u
#define BCP_ALIGN_COUNTER_MASK 0x0000FFFFu

static inline uint32_t bcp_align_link_reg(unsigned link, uint32_t offset)
{
    return BCP_ALIGN_LINK_BASE + BCP_ALIGN_LINK_STRIDE * link + offset;
}

/* side links; input k is link 22 + k */
#define BCP_SIDE_BASE 0x03000u

#define BCP_SIDE_ENABLE 0x03000u
#define BCP_SIDE_ENABLE_RESET 0x0u
#define BCP_SIDE_ENABLE_MASK 0x00000003u
#define BCP_SIDE_ENABLE_INPUT(k) (1u << (unsigned)(k))

#define BCP_SIDE_DELAY 0x03004u
#define BCP_SIDE_DELAY_RESET 0u
#define BCP_SIDE_DELAY_MASK 0x000001FFu
#define BCP_SIDE_DELAY_MAX 511u

#define BCP_CHIP_ID 0x03008u
#define BCP_CHIP_ID_RESET 0u
#define BCP_CHIP_ID_MASK 0x000000FFu

#define BCP_SIDE_STATUS 0x0300Cu
#define BCP_SIDE_STATUS_RESET 0x0000000Cu
#define BCP_SIDE_STATUS_ENABLE_MASK 0x00000003u
#define BCP_SIDE_STATUS_PROBATION_SHIFT 2u
#define BCP_SIDE_STATUS_PROBATION_MASK 0x0000000Cu
#define BCP_SIDE_STATUS_DELAY_SHIFT 8u
#define BCP_SIDE_STATUS_DELAY_MASK 0x0001FF00u
#define BCP_SIDE_STATUS_CHIP_ID_SHIFT 24u
#define BCP_SIDE_STATUS_CHIP_ID_MASK 0xFF000000u

/* side lane counters use the aligner's counter offsets */
#define BCP_SIDE_LINK_BASE 0x03100u
#define BCP_SIDE_LINK_STRIDE 0x20u

static inline uint32_t bcp_side_link_reg(unsigned input, uint32_t offset)
{
    return BCP_SIDE_LINK_BASE + BCP_SIDE_LINK_STRIDE * input + offset;
}

/* side frame word 0 */
#define BCP_SIDE_FRAME_OVERFLOW_BIT 12u
#define BCP_SIDE_FRAME_TREE_ERROR_BIT 13u
#define BCP_SIDE_FRAME_ZEROED_A_BIT 14u
#define BCP_SIDE_FRAME_ZEROED_B_BIT 15u
#define BCP_SIDE_FRAME_MULT_SHIFT 16u

/* side object word */
#define BCP_SIDE_OBJECT_CHIP_ID_SHIFT 48u
#define BCP_SIDE_OBJECT_KEY_TAU_BIT 56u

/* tower mapper */
#define BCP_MAP_BASE 0x04000u

#define BCP_SLOT_BASE 0x04000u
#define BCP_NUM_SLOTS 576u
#define BCP_SLOT_ENABLE (1u << 0)
#define BCP_SLOT_PHI_SHIFT 1u
#define BCP_SLOT_PHI_MASK 0x0000003Eu
#define BCP_SLOT_ETA_SHIFT 6u
#define BCP_SLOT_ETA_MASK 0x000003C0u
#define BCP_SLOT_LAYER (1u << 10)
#define BCP_SLOT_PHI_MAX 18u
#define BCP_SLOT_ETA_MAX 10u
#define BCP_NUM_POSITIONS 418u

static inline uint32_t bcp_slot_reg(unsigned slot)
{
    return BCP_SLOT_BASE + 4u * slot;
}

static inline uint32_t bcp_slot_value(unsigned enable, unsigned phi, unsigned eta, unsigned layer)
{
    return (enable ? BCP_SLOT_ENABLE : 0u) | ((uint32_t)phi << BCP_SLOT_PHI_SHIFT)
        | ((uint32_t)eta << BCP_SLOT_ETA_SHIFT) | (layer ? BCP_SLOT_LAYER : 0u);
}

/* reset value of slot s: s < 418 is enabled and feeds position s, the rest are disabled */
static inline uint32_t bcp_slot_reset(unsigned slot)
{
    if (slot >= BCP_NUM_POSITIONS) {
        return 0u;
    }
    return bcp_slot_value(1u, (slot / 11u) % 19u, slot % 11u, slot / 209u);
}

#define BCP_MASK_BASE 0x05000u
#define BCP_NUM_MASK_WORDS 14u
#define BCP_MASK_RESET 0x0u

static inline uint32_t bcp_mask_reg(unsigned word)
{
    return BCP_MASK_BASE + 4u * word;
}

#define BCP_MAP_VERSION 0x05100u
#define BCP_MAP_VERSION_RESET 0x0u
#define BCP_MAP_VERSION_MASK 0x000000FFu

#define BCP_PROBATION 0x05104u
#define BCP_PROBATION_RESET 0x00000FFFu

/* strip mapper; group g is group g % 16 of strip link g / 16 */
#define BCP_STRIP_MAP_BASE 0x06000u

#define BCP_STRIP_GROUP_BASE 0x06000u
#define BCP_NUM_STRIP_GROUPS 160u
#define BCP_STRIP_GROUPS_PER_LINK 16u
#define BCP_STRIP_GROUP_ENABLE (1u << 0)
#define BCP_STRIP_GROUP_PHI_SHIFT 1u
#define BCP_STRIP_GROUP_PHI_MASK 0x0000003Eu
#define BCP_STRIP_GROUP_ETA_SHIFT 6u
#define BCP_STRIP_GROUP_ETA_MASK 0x000003C0u
#define BCP_STRIP_GROUP_PHI_MAX 16u
#define BCP_STRIP_GROUP_ETA_MAX 8u
#define BCP_NUM_STRIP_POSITIONS 153u

static inline uint32_t bcp_strip_group_reg(unsigned group)
{
    return BCP_STRIP_GROUP_BASE + 4u * group;
}

static inline uint32_t bcp_strip_group_value(unsigned enable, unsigned phi, unsigned eta)
{
    return (enable ? BCP_STRIP_GROUP_ENABLE : 0u) | ((uint32_t)phi << BCP_STRIP_GROUP_PHI_SHIFT)
        | ((uint32_t)eta << BCP_STRIP_GROUP_ETA_SHIFT);
}

/* reset value of group g: g < 153 is enabled and feeds position 9 * phi + eta = g */
static inline uint32_t bcp_strip_group_reset(unsigned group)
{
    if (group >= BCP_NUM_STRIP_POSITIONS) {
        return 0u;
    }
    return bcp_strip_group_value(1u, group / 9u, group % 9u);
}

#define BCP_STRIP_PROBATION 0x06400u
#define BCP_STRIP_PROBATION_RESET 0x000003FFu

/* pile-up subtraction; layer 0 em, layer 1 hadronic */
#define BCP_PILEUP_BASE 0x07000u
#define BCP_NUM_PU_LAYERS 2u
#define BCP_PU_TABLE_RESET 0x0u
#define BCP_PU_CEIL_MASK 0x000003FFu
#define BCP_PU_SCALE_SHIFT 10u
#define BCP_PU_SCALE_MASK 0x0003FC00u
#define BCP_PU_OFFSET_SHIFT 18u
#define BCP_PU_OFFSET_MASK 0x03FC0000u

static inline uint32_t bcp_pu_table_reg(unsigned layer, unsigned bin)
{
    return BCP_PILEUP_BASE + 0x80u * layer + 4u * bin;
}

static inline uint32_t bcp_pu_table_value(unsigned ceil, unsigned scale, unsigned offset)
{
    return (ceil & BCP_PU_CEIL_MASK) | ((uint32_t)(scale & 0xFFu) << BCP_PU_SCALE_SHIFT)
        | ((uint32_t)(offset & 0xFFu) << BCP_PU_OFFSET_SHIFT);
}

/* decision engine */
#define BCP_DEC_BASE 0x08000u
#define BCP_NUM_SETS 16u
#define BCP_NUM_ETA_BINS 25u

#define BCP_THR_A_RESET 0x03FF0FFFu
#define BCP_THR_A_CLUSTER_MASK 0x00000FFFu
#define BCP_THR_A_EM_ISO_SHIFT 16u
#define BCP_THR_A_EM_ISO_MASK 0x03FF0000u

#define BCP_THR_B_RESET 0x03FF03FFu
#define BCP_THR_B_HAD_ISO_MASK 0x000003FFu
#define BCP_THR_B_HAD_CORE_SHIFT 16u
#define BCP_THR_B_HAD_CORE_MASK 0x03FF0000u

static inline uint32_t bcp_thr_a_reg(unsigned set, unsigned bin)
{
    return BCP_DEC_BASE + 0x100u * set + 8u * bin;
}

static inline uint32_t bcp_thr_b_reg(unsigned set, unsigned bin)
{
    return BCP_DEC_BASE + 0x100u * set + 8u * bin + 4u;
}

#define BCP_SET_MODE 0x09000u
#define BCP_SET_MODE_RESET 0x0u
#define BCP_SET_MODE_TAU(set) (1u << (unsigned)(set))
#define BCP_SET_MODE_MASK 0x0000FF00u

#define BCP_SHAPE_ENABLE_BASE 0x09040u
#define BCP_SHAPE_ENABLE_RESET 0x0u
#define BCP_SHAPE_ENABLE_CONCENTRATION (1u << 0)
#define BCP_SHAPE_ENABLE_WIDTH (1u << 1)
#define BCP_SHAPE_ENABLE_HAD_FRACTION (1u << 2)
#define BCP_SHAPE_ENABLE_MASK 0x00000007u

static inline uint32_t bcp_shape_enable_reg(unsigned set)
{
    return BCP_SHAPE_ENABLE_BASE + 4u * set;
}

#define BCP_THR_C_BASE 0x09400u
#define BCP_THR_C_RESET 0x00FFFF00u
#define BCP_THR_C_CONCENTRATION_MASK 0x000000FFu
#define BCP_THR_C_WIDTH_SHIFT 8u
#define BCP_THR_C_WIDTH_MASK 0x0000FF00u
#define BCP_THR_C_HAD_FRACTION_SHIFT 16u
#define BCP_THR_C_HAD_FRACTION_MASK 0x00FF0000u

static inline uint32_t bcp_thr_c_reg(unsigned set, unsigned bin)
{
    return BCP_THR_C_BASE + 0x80u * set + 4u * bin;
}

#define BCP_COL_BIN_BASE 0x09010u
#define BCP_NUM_COLUMNS 8u
#define BCP_COL_BIN_MASK 0x0000001Fu

static inline uint32_t bcp_col_bin_reg(unsigned column)
{
    return BCP_COL_BIN_BASE + 4u * column;
}

/* reset value of COL_BIN c is c */
static inline uint32_t bcp_col_bin_reset(unsigned column)
{
    return column;
}

/* jet finder; word 0 of every jet frame carries the marker in bits 63:56 */
#define BCP_JET_FRAME_MARKER 0x1Eu
#define BCP_JET_FRAME_MARKER_SHIFT 56u

#define BCP_JET_BASE 0x0C000u
#define BCP_NUM_JET_SETS 8u

#define BCP_JET_THR_RESET 0x00007FFFu
#define BCP_JET_THR_MASK 0x00007FFFu

static inline uint32_t bcp_jet_thr_reg(unsigned set, unsigned bin)
{
    return BCP_JET_BASE + 0x80u * set + 4u * bin;
}

#define BCP_JET_SIZE 0x0C400u
#define BCP_JET_SIZE_RESET 0x0u
#define BCP_JET_SIZE_CORE(set) (1u << (unsigned)(set))
#define BCP_JET_SIZE_MASK 0x000000FFu

/* energy sums */
#define BCP_ENERGY_BASE 0x0E000u
#define BCP_NUM_PHI_ROWS 16u

#define BCP_NOISE_CUT_RESET 0x0u
#define BCP_NOISE_CUT_EM_MASK 0x000003FFu
#define BCP_NOISE_CUT_HAD_SHIFT 16u
#define BCP_NOISE_CUT_HAD_MASK 0x03FF0000u

static inline uint32_t bcp_noise_cut_reg(unsigned bin)
{
    return BCP_ENERGY_BASE + 4u * bin;
}

/* weights are signed 12-bit values in units of 1/1024 */
#define BCP_WEIGHT_RESET 0x0u
#define BCP_WEIGHT_MASK 0x00000FFFu
#define BCP_WEIGHT_COS_BASE 0x0E100u
#define BCP_WEIGHT_SIN_BASE 0x0E140u

static inline uint32_t bcp_weight_cos_reg(unsigned row)
{
    return BCP_WEIGHT_COS_BASE + 4u * row;
}

static inline uint32_t bcp_weight_sin_reg(unsigned row)
{
    return BCP_WEIGHT_SIN_BASE + 4u * row;
}

static inline uint32_t bcp_weight_field(int weight)
{
    return (uint32_t)weight & BCP_WEIGHT_MASK;
}

/* readout */
#define BCP_READOUT_BASE 0x0A000u

#define BCP_TOWER_OFFSET 0x0A000u
#define BCP_TOWER_OFFSET_RESET 0x0u
#define BCP_RESULT_OFFSET 0x0A004u
#define BCP_RESULT_OFFSET_RESET 0x0u
#define BCP_OFFSET_MASK 0x000000FFu

#define BCP_TOWER_SLICES 0x0A008u
#define BCP_TOWER_SLICES_RESET 1u
#define BCP_RESULT_SLICES 0x0A00Cu
#define BCP_RESULT_SLICES_RESET 1u
#define BCP_SLICES_MASK 0x00000007u
#define BCP_SLICES_MIN 1u
#define BCP_SLICES_MAX 5u

#define BCP_PIPE_STATUS 0x0A010u
#define BCP_PIPE_STATUS_RESET 0x00110000u
#define BCP_PIPE_STATUS_TOWER_OFFSET_MASK 0x000000FFu
#define BCP_PIPE_STATUS_RESULT_OFFSET_SHIFT 8u
#define BCP_PIPE_STATUS_RESULT_OFFSET_MASK 0x0000FF00u
#define BCP_PIPE_STATUS_TOWER_SLICES_SHIFT 16u
#define BCP_PIPE_STATUS_TOWER_SLICES_MASK 0x00070000u
#define BCP_PIPE_STATUS_RESULT_SLICES_SHIFT 20u
#define BCP_PIPE_STATUS_RESULT_SLICES_MASK 0x00700000u
#define BCP_PIPE_STATUS_JET_SLICES_SHIFT 24u
#define BCP_PIPE_STATUS_JET_SLICES_MASK 0x07000000u
#define BCP_PIPE_STATUS_FINE_SLICES_SHIFT 28u
#define BCP_PIPE_STATUS_FINE_SLICES_MASK 0x70000000u

#define BCP_JET_SLICES 0x0A014u
#define BCP_JET_SLICES_RESET 0u
#define BCP_JET_SLICES_MIN 0u
#define BCP_JET_SLICES_MAX 5u

#define BCP_FINE_SLICES 0x0A018u
#define BCP_FINE_SLICES_RESET 0u
#define BCP_FINE_SLICES_MIN 0u
#define BCP_FINE_SLICES_MAX 5u

/* ARM is refused while SIDE_SLICES is above RESULT_SLICES */
#define BCP_SIDE_SLICES 0x0A01Cu
#define BCP_SIDE_SLICES_RESET 0u
#define BCP_SIDE_SLICES_MIN 0u
#define BCP_SIDE_SLICES_MAX 5u

#define BCP_SIDE_PIPE_STATUS 0x0A020u
#define BCP_SIDE_PIPE_STATUS_RESET 0x0u
#define BCP_SIDE_PIPE_STATUS_SLICES_MASK 0x00000007u

#define BCP_BUSY_EVENTS 0x0A100u
#define BCP_BUSY_EVENTS_RESET 2u
#define BCP_BUSY_EVENTS_MASK 0x0000000Fu
#define BCP_BUSY_EVENTS_MIN 1u
#define BCP_BUSY_EVENTS_MAX 15u

/* RO_STATUS reads the live state of the derandomizer, so it has no fixed reset value */
#define BCP_RO_STATUS 0x0A104u
#define BCP_RO_STATUS_QUEUED_MASK 0x0000007Fu
#define BCP_RO_STATUS_FREE_TOWER_SHIFT 8u
#define BCP_RO_STATUS_FREE_TOWER_MASK 0x00007F00u
#define BCP_RO_STATUS_FREE_RESULT_SHIFT 16u
#define BCP_RO_STATUS_FREE_RESULT_MASK 0x01FF0000u
#define BCP_RO_STATUS_BUSY (1u << 31)

#define BCP_RO_EVENTS 0x0A108u
#define BCP_RO_EVENTS_RESET 0x0u
#define BCP_RO_TRUNCATED 0x0A10Cu
#define BCP_RO_TRUNCATED_RESET 0x0u
#define BCP_RO_LOST 0x0A110u
#define BCP_RO_LOST_RESET 0x0u
#define BCP_RO_BUSY_CYCLES 0x0A114u
#define BCP_RO_BUSY_CYCLES_RESET 0x0u
#define BCP_RO_CLEAR 0x0A118u
#define BCP_RO_CLEAR_RESET 0x0u

/* playback and spy */
#define BCP_PLAY_BASE 0x10000u

#define BCP_PLAY_ENABLE 0x10000u
#define BCP_PLAY_ENABLE_RESET 0x0u
#define BCP_PLAY_RAW 0x10004u
#define BCP_PLAY_RAW_RESET 0x0u
#define BCP_PLAY_ACTIVE 0x10008u
#define BCP_PLAY_ACTIVE_RESET 0x0u
#define BCP_PLAY_LINKS_MASK 0x00000FFFu
#define BCP_PLAY_ALL_LINKS_MASK 0x00FFFFFFu
#define BCP_PLAY_LINK(link) (1u << (link))

#define BCP_PLAY_LENGTH_BASE 0x10040u
#define BCP_PLAY_LENGTH_RESET 1u
#define BCP_PLAY_LENGTH_MASK 0x0000001Fu
#define BCP_PLAY_LENGTH_MIN 1u
#define BCP_PLAY_LENGTH_MAX 25u

#define BCP_PLAY_DELAY_BASE 0x10080u
#define BCP_PLAY_DELAY_RESET 0x0u
#define BCP_PLAY_DELAY_MASK 0x000000FFu

#define BCP_SPY_START 0x10100u
#define BCP_SPY_START_RESET 0x0u
#define BCP_SPY_START_MASK 0x00000FFFu
#define BCP_SPY_START_MAX 3563u

#define BCP_SPY_CROSSINGS 0x10104u
#define BCP_SPY_CROSSINGS_RESET 1u
#define BCP_SPY_CROSSINGS_MASK 0x0000001Fu
#define BCP_SPY_CROSSINGS_MIN 1u
#define BCP_SPY_CROSSINGS_MAX 25u

#define BCP_SPY_CTRL 0x10108u
#define BCP_SPY_CTRL_RESET 0x0u
#define BCP_SPY_CTRL_ARM (1u << 0)
#define BCP_SPY_CTRL_STOP (1u << 1)

#define BCP_SPY_STATUS 0x1010Cu
#define BCP_SPY_STATUS_RESET 0x0u
#define BCP_SPY_STATUS_ARMED (1u << 0)
#define BCP_SPY_STATUS_RUNNING (1u << 1)
#define BCP_SPY_STATUS_DONE (1u << 2)
#define BCP_SPY_STATUS_SIDE_RUNNING (1u << 3)
#define BCP_SPY_STATUS_CAPTURED_SHIFT 8u
#define BCP_SPY_STATUS_CAPTURED_MASK 0x00001F00u
#define BCP_SPY_STATUS_FIRST_BUNCH_SHIFT 16u
#define BCP_SPY_STATUS_FIRST_BUNCH_MASK 0x0FFF0000u

/* buffer windows: word a of link i as a low and a high half */
#define BCP_PLAY_BUF_BASE 0x14000u
#define BCP_SPY_BUF_BASE 0x1A000u
#define BCP_BUF_LINK_STRIDE 0x800u
#define BCP_BUF_WORDS 256u
#define BCP_BUF_LO_OFFSET 0x0u
#define BCP_BUF_HI_OFFSET 0x4u

static inline uint32_t bcp_play_length_reg(unsigned link)
{
    return BCP_PLAY_LENGTH_BASE + 4u * link;
}

static inline uint32_t bcp_play_delay_reg(unsigned link)
{
    return BCP_PLAY_DELAY_BASE + 4u * link;
}

static inline uint32_t bcp_play_buf_reg(unsigned link, unsigned word, uint32_t half)
{
    return BCP_PLAY_BUF_BASE + BCP_BUF_LINK_STRIDE * link + 8u * word + half;
}

static inline uint32_t bcp_spy_buf_reg(unsigned link, unsigned word, uint32_t half)
{
    return BCP_SPY_BUF_BASE + BCP_BUF_LINK_STRIDE * link + 8u * word + half;
}

/* strip link j (link 12 + j) has the tower link layout at base 0x20000 */
#define BCP_STRIP_PLAY_BASE 0x20000u
#define BCP_STRIP_PLAY_LENGTH_BASE 0x20040u
#define BCP_STRIP_PLAY_DELAY_BASE 0x20080u
#define BCP_STRIP_PLAY_BUF_BASE 0x24000u
#define BCP_STRIP_SPY_BUF_BASE 0x2A000u

static inline uint32_t bcp_strip_play_length_reg(unsigned strip)
{
    return BCP_STRIP_PLAY_LENGTH_BASE + 4u * strip;
}

static inline uint32_t bcp_strip_play_delay_reg(unsigned strip)
{
    return BCP_STRIP_PLAY_DELAY_BASE + 4u * strip;
}

static inline uint32_t bcp_strip_play_buf_reg(unsigned strip, unsigned word, uint32_t half)
{
    return BCP_STRIP_PLAY_BUF_BASE + BCP_BUF_LINK_STRIDE * strip + 8u * word + half;
}

static inline uint32_t bcp_strip_spy_buf_reg(unsigned strip, unsigned word, uint32_t half)
{
    return BCP_STRIP_SPY_BUF_BASE + BCP_BUF_LINK_STRIDE * strip + 8u * word + half;
}

/* side input k (link 22 + k) has the strip link layout at base 0x30000 */
#define BCP_SIDE_PLAY_BASE 0x30000u
#define BCP_SIDE_PLAY_LENGTH_BASE 0x30040u
#define BCP_SIDE_PLAY_DELAY_BASE 0x30080u
#define BCP_SIDE_PLAY_BUF_BASE 0x34000u
#define BCP_SIDE_SPY_BUF_BASE 0x3A000u

static inline uint32_t bcp_side_play_length_reg(unsigned input)
{
    return BCP_SIDE_PLAY_LENGTH_BASE + 4u * input;
}

static inline uint32_t bcp_side_play_delay_reg(unsigned input)
{
    return BCP_SIDE_PLAY_DELAY_BASE + 4u * input;
}

static inline uint32_t bcp_side_play_buf_reg(unsigned input, unsigned word, uint32_t half)
{
    return BCP_SIDE_PLAY_BUF_BASE + BCP_BUF_LINK_STRIDE * input + 8u * word + half;
}

static inline uint32_t bcp_side_spy_buf_reg(unsigned input, unsigned word, uint32_t half)
{
    return BCP_SIDE_SPY_BUF_BASE + BCP_BUF_LINK_STRIDE * input + 8u * word + half;
}

#endif
