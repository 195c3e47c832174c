/* gcc -Wall -Wextra -Werror -std=c99 -Iinclude dv/unit/control/header_check.c && ./a.out */
#include <stdio.h>

#include "bcp_regs.h"
#include "bcp_pulse_regs.h"

static int failures;

static void check(const char *what, uint32_t seen, uint32_t expected)
{
    if (seen != expected) {
        printf("%s: 0x%05x, expected 0x%05x\n", what, (unsigned)seen, (unsigned)expected);
        failures++;
    }
}

int main(void)
{
    unsigned slot;
    unsigned group;

    check("ID reset", BCP_ID_RESET, 0x42435031u);
    check("SCRATCH", BCP_SCRATCH, 0x0003Cu);
    check("ERROR_STATUS link 11", BCP_ERROR_LINK(11), 0x08000000u);
    check("ERROR_STATUS all", BCP_ERROR_ALL,
          BCP_ERROR_TIMING | BCP_ERROR_RECEIVER | BCP_ERROR_ALIGNER | BCP_ERROR_TRUNCATED
              | BCP_ERROR_LOST_ACCEPT | BCP_ERROR_LINK_MASK);
    check("RX_CLEAR of link 11", bcp_rx_reg(11, BCP_RX_CLEAR_OFFSET), 0x012D0u);
    check("ABORTS of link 3", bcp_align_link_reg(3, BCP_ABORTS_OFFSET), 0x0216Cu);
    check("last SLOT", bcp_slot_reg(BCP_NUM_SLOTS - 1), 0x048FCu);
    check("last MASK", bcp_mask_reg(BCP_NUM_MASK_WORDS - 1), 0x05034u);
    check("THR_B of set 15 bin 24", bcp_thr_b_reg(15, 24), 0x08FC4u);
    check("COL_BIN 7", bcp_col_bin_reg(7), 0x0902Cu);
    check("JET_THR of set 7 bin 24", bcp_jet_thr_reg(7, 24), 0x0C3E0u);
    check("JET_SIZE", BCP_JET_SIZE, 0x0C400u);
    check("NOISE_CUT bin 24", bcp_noise_cut_reg(24), 0x0E060u);
    check("WEIGHT_COS row 15", bcp_weight_cos_reg(15), 0x0E13Cu);
    check("WEIGHT_SIN row 15", bcp_weight_sin_reg(15), 0x0E17Cu);
    check("weight -2048", bcp_weight_field(-2048), 0x800u);
    check("JET_SLICES", BCP_JET_SLICES, 0x0A014u);
    check("PLAY_ACTIVE", BCP_PLAY_ACTIVE, 0x10008u);
    check("PLAY_LENGTH of link 11", bcp_play_length_reg(11), 0x1006Cu);
    check("PLAY_DELAY of link 11", bcp_play_delay_reg(11), 0x100ACu);
    check("SPY_STATUS", BCP_SPY_STATUS, 0x1010Cu);
    check("first PLAY_BUF_LO", bcp_play_buf_reg(0, 0, BCP_BUF_LO_OFFSET), 0x14000u);
    check("last PLAY_BUF_HI", bcp_play_buf_reg(11, BCP_BUF_WORDS - 1, BCP_BUF_HI_OFFSET), 0x19FFCu);
    check("first SPY_BUF_LO", bcp_spy_buf_reg(0, 0, BCP_BUF_LO_OFFSET), 0x1A000u);
    check("last SPY_BUF_HI", bcp_spy_buf_reg(11, BCP_BUF_WORDS - 1, BCP_BUF_HI_OFFSET), 0x1FFFCu);
    check("VERSION reset", BCP_VERSION_RESET, 0x00010400u);
    check("first PU_TABLE", bcp_pu_table_reg(0, 0), 0x07000u);
    check("PU_TABLE of layer 1 bin 24", bcp_pu_table_reg(1, 24), 0x070E0u);
    check("PU_TABLE fields", bcp_pu_table_value(1023u, 255u, 255u), 0x03FFFFFFu);
    check("PU_TABLE OFFSET field", bcp_pu_table_value(0u, 0u, 1u), 1u << 18);
    check("LINK_RESYNC all links", BCP_LINK_RESYNC_MASK, (1u << BCP_NUM_ALL_LINKS) - 1u);
    check("STRIP_ERROR_STATUS", BCP_STRIP_ERROR_STATUS, 0x00040u);
    check("STRIP_IRQ_ENABLE", BCP_STRIP_IRQ_ENABLE, 0x00044u);
    check("STRIP_ERROR_STATUS strip link 9", BCP_STRIP_ERROR_LINK(9), 0x200u);
    check("RX_CLEAR of link 21", bcp_rx_reg(21, BCP_RX_CLEAR_OFFSET), 0x01550u);
    check("ALIGN_CLEAR of link 21", bcp_align_link_reg(21, BCP_ALIGN_CLEAR_OFFSET), 0x023B0u);
    check("STRIP_ENABLE", BCP_STRIP_ENABLE, 0x02010u);
    check("ALIGN_STATUS strip field", BCP_ALIGN_STATUS_STRIP_MASK,
          BCP_STRIP_ENABLE_MASK << BCP_ALIGN_STATUS_STRIP_SHIFT);
    check("first STRIP_GROUP", bcp_strip_group_reg(0), 0x06000u);
    check("last STRIP_GROUP", bcp_strip_group_reg(BCP_NUM_STRIP_GROUPS - 1), 0x0627Cu);
    check("STRIP_PROBATION", BCP_STRIP_PROBATION, 0x06400u);
    check("STRIP_PROBATION reset", BCP_STRIP_PROBATION_RESET, (1u << BCP_NUM_STRIP_LINKS) - 1u);
    check("groups", BCP_NUM_STRIP_GROUPS, BCP_NUM_STRIP_LINKS * BCP_STRIP_GROUPS_PER_LINK);
    check("SHAPE_ENABLE of set 0", bcp_shape_enable_reg(0), 0x09040u);
    check("SHAPE_ENABLE of set 15", bcp_shape_enable_reg(15), 0x0907Cu);
    check("first THR_C", bcp_thr_c_reg(0, 0), 0x09400u);
    check("THR_C of set 15 bin 24", bcp_thr_c_reg(15, 24), 0x09BE0u);
    check("THR_C reset", BCP_THR_C_RESET,
          (255u << BCP_THR_C_WIDTH_SHIFT) | (255u << BCP_THR_C_HAD_FRACTION_SHIFT));
    check("FINE_SLICES", BCP_FINE_SLICES, 0x0A018u);
    check("PIPE_STATUS strip field", BCP_PIPE_STATUS_FINE_SLICES_MASK,
          7u << BCP_PIPE_STATUS_FINE_SLICES_SHIFT);
    check("PLAY_ENABLE all links", BCP_PLAY_ALL_LINKS_MASK, (1u << BCP_NUM_ALL_LINKS) - 1u);
    check("PLAY_LENGTH of strip link 9", bcp_strip_play_length_reg(9), 0x20064u);
    check("PLAY_DELAY of strip link 9", bcp_strip_play_delay_reg(9), 0x200A4u);
    check("first strip PLAY_BUF_LO", bcp_strip_play_buf_reg(0, 0, BCP_BUF_LO_OFFSET), 0x24000u);
    check("last strip PLAY_BUF_HI", bcp_strip_play_buf_reg(9, BCP_BUF_WORDS - 1, BCP_BUF_HI_OFFSET),
          0x28FFCu);
    check("first strip SPY_BUF_LO", bcp_strip_spy_buf_reg(0, 0, BCP_BUF_LO_OFFSET), 0x2A000u);
    check("last strip SPY_BUF_HI", bcp_strip_spy_buf_reg(9, BCP_BUF_WORDS - 1, BCP_BUF_HI_OFFSET),
          0x2EFFCu);
    check("strip playback beside tower playback",
          bcp_strip_play_buf_reg(3, 17, BCP_BUF_HI_OFFSET) - bcp_play_buf_reg(3, 17, BCP_BUF_HI_OFFSET),
          0x10000u);
    check("side links", BCP_FIRST_SIDE_LINK + BCP_NUM_SIDE_LINKS, BCP_NUM_ALL_LINKS);
    check("RX_CLEAR of link 23", bcp_rx_reg(23, BCP_RX_CLEAR_OFFSET), 0x015D0u);
    check("STRIP_ERROR_STATUS side inputs", BCP_SIDE_ERROR_MASK,
          BCP_SIDE_ERROR_INPUT(0) | BCP_SIDE_ERROR_INPUT(1));
    check("STRIP_ERROR_STATUS input B", BCP_SIDE_ERROR_INPUT(1), 0x800u);
    check("STRIP_ERROR_STATUS strip and side bits", BCP_STRIP_ERROR_MASK | BCP_SIDE_ERROR_MASK,
          0xFFFu);
    check("SIDE_ENABLE", BCP_SIDE_ENABLE, 0x03000u);
    check("SIDE_ENABLE reset", BCP_SIDE_ENABLE_RESET, 0u);
    check("SIDE_DELAY", BCP_SIDE_DELAY, 0x03004u);
    check("SIDE_DELAY reset", BCP_SIDE_DELAY_RESET, 0u);
    check("SIDE_DELAY range", BCP_SIDE_DELAY_MASK, BCP_SIDE_DELAY_MAX);
    check("CHIP_ID", BCP_CHIP_ID, 0x03008u);
    check("CHIP_ID reset", BCP_CHIP_ID_RESET, 0u);
    check("SIDE_STATUS", BCP_SIDE_STATUS, 0x0300Cu);
    check("SIDE_STATUS reset", BCP_SIDE_STATUS_RESET, 0x0000000Cu);
    check("SIDE_STATUS fields",
          BCP_SIDE_STATUS_ENABLE_MASK | BCP_SIDE_STATUS_PROBATION_MASK | BCP_SIDE_STATUS_DELAY_MASK
              | BCP_SIDE_STATUS_CHIP_ID_MASK,
          0xFF01FF0Fu);
    check("TAG_ERRORS of input A", bcp_side_link_reg(0, 0x0u), 0x03100u);
    check("ALIGN_CLEAR of input B", bcp_side_link_reg(1, BCP_ALIGN_CLEAR_OFFSET), 0x03130u);
    check("SIDE_SLICES", BCP_SIDE_SLICES, 0x0A01Cu);
    check("SIDE_SLICES reset", BCP_SIDE_SLICES_RESET, 0u);
    check("SIDE_PIPE_STATUS", BCP_SIDE_PIPE_STATUS, 0x0A020u);
    check("SIDE_PIPE_STATUS reset", BCP_SIDE_PIPE_STATUS_RESET, 0u);
    check("SPY_STATUS side running", BCP_SPY_STATUS_SIDE_RUNNING, 0x8u);
    check("PLAY_LENGTH of input B", bcp_side_play_length_reg(1), 0x30044u);
    check("PLAY_DELAY of input B", bcp_side_play_delay_reg(1), 0x30084u);
    check("first side PLAY_BUF_LO", bcp_side_play_buf_reg(0, 0, BCP_BUF_LO_OFFSET), 0x34000u);
    check("last side PLAY_BUF_HI", bcp_side_play_buf_reg(1, BCP_BUF_WORDS - 1, BCP_BUF_HI_OFFSET),
          0x34FFCu);
    check("first side SPY_BUF_LO", bcp_side_spy_buf_reg(0, 0, BCP_BUF_LO_OFFSET), 0x3A000u);
    check("last side SPY_BUF_HI", bcp_side_spy_buf_reg(1, BCP_BUF_WORDS - 1, BCP_BUF_HI_OFFSET),
          0x3AFFCu);
    check("PIPE_STATUS reset", BCP_PIPE_STATUS_RESET,
          (BCP_TOWER_SLICES_RESET << BCP_PIPE_STATUS_TOWER_SLICES_SHIFT)
              | (BCP_RESULT_SLICES_RESET << BCP_PIPE_STATUS_RESULT_SLICES_SHIFT));

    /* pulse processor */
    check("pulse ID reset", BCP_PULSE_ID_RESET, 0x42435050u);
    check("pulse SAMPLE_PHASE", BCP_PULSE_SAMPLE_PHASE, 0x0034u);
    check("pulse SPY_STATUS", BCP_PULSE_SPY_STATUS, 0x011Cu);
    check("pulse COEF of channel 0", bcp_pulse_channel_reg(0, BCP_PULSE_COEF_OFFSET), 0x1000u);
    check("pulse CHANNEL_ENABLE of channel 47",
          bcp_pulse_channel_reg(BCP_PULSE_CHANNELS - 1, BCP_PULSE_CHANNEL_ENABLE_OFFSET), 0x15F0u);
    check("pulse COEF reset", BCP_PULSE_COEF_RESET, bcp_pulse_coef_value(2, 19, 31, 21, 10));
    check("pulse coefficient -32", bcp_pulse_coef_value(0, 0, 0, 0, -32), 0x20u << 24);
    check("pulse PEDESTAL reset", BCP_PULSE_PEDESTAL_RESET, 32u * (2u + 19u + 31u + 21u + 10u));
    check("pulse pedestal -1", bcp_pulse_pedestal_field(-1), 0x7FFFFu);
    check("pulse CALIB fields", bcp_pulse_calib_value(4095u, 1023u), 0x03FF0FFFu);
    check("pulse SAT reset", BCP_PULSE_SAT_RESET, 0x0190003Cu);
    check("last pulse PLAY_BUF_HI",
          bcp_pulse_play_buf_reg(BCP_PULSE_PLAY_WORDS - 1, BCP_PULSE_BUF_HI_OFFSET), 0x263Cu);
    check("last pulse spy sample word",
          bcp_pulse_spy_sample_reg(BCP_PULSE_SPY_SAMPLE_WORDS - 1, BCP_PULSE_BUF_HI_OFFSET), 0x363Cu);
    check("last pulse spy frame word",
          bcp_pulse_spy_frame_reg(BCP_PULSE_SPY_FRAME_WORDS - 1, BCP_PULSE_BUF_HI_OFFSET), 0x47CCu);
    check("pulse spy words", BCP_PULSE_SPY_SAMPLE_WORDS + BCP_PULSE_SPY_FRAME_WORDS, 450u);

    /* slot s < 418 feeds position (layer * 19 + phi) * 11 + eta = s */
    for (slot = 0; slot < BCP_NUM_SLOTS; slot++) {
        uint32_t value = bcp_slot_reset(slot);
        uint32_t phi = (value & BCP_SLOT_PHI_MASK) >> BCP_SLOT_PHI_SHIFT;
        uint32_t eta = (value & BCP_SLOT_ETA_MASK) >> BCP_SLOT_ETA_SHIFT;
        uint32_t layer = (value & BCP_SLOT_LAYER) ? 1u : 0u;
        if (slot < BCP_NUM_POSITIONS) {
            check("slot position", (layer * 19u + phi) * 11u + eta, slot);
            check("slot enable", value & BCP_SLOT_ENABLE, BCP_SLOT_ENABLE);
        } else {
            check("slot disabled", value, 0u);
        }
    }

    /* group g < 153 feeds position 9 * phi + eta = g */
    for (group = 0; group < BCP_NUM_STRIP_GROUPS; group++) {
        uint32_t value = bcp_strip_group_reset(group);
        uint32_t phi = (value & BCP_STRIP_GROUP_PHI_MASK) >> BCP_STRIP_GROUP_PHI_SHIFT;
        uint32_t eta = (value & BCP_STRIP_GROUP_ETA_MASK) >> BCP_STRIP_GROUP_ETA_SHIFT;
        if (group < BCP_NUM_STRIP_POSITIONS) {
            check("group position", phi * 9u + eta, group);
            check("group phi range", phi <= BCP_STRIP_GROUP_PHI_MAX, 1u);
            check("group eta range", eta <= BCP_STRIP_GROUP_ETA_MAX, 1u);
            check("group enable", value & BCP_STRIP_GROUP_ENABLE, BCP_STRIP_GROUP_ENABLE);
        } else {
            check("group disabled", value, 0u);
        }
    }

    if (failures == 0) {
        printf("TEST PASSED\n");
    }
    return failures != 0;
}
