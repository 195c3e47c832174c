/* gcc -Wall -Wextra -Werror -std=c99 -Iinclude dv/unit/control/header_check.c && ./a.out */
#include <stdio.h>

#include "bcp_regs.h"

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
    check("PIPE_STATUS reset", BCP_PIPE_STATUS_RESET,
          (BCP_TOWER_SLICES_RESET << BCP_PIPE_STATUS_TOWER_SLICES_SHIFT)
              | (BCP_RESULT_SLICES_RESET << BCP_PIPE_STATUS_RESULT_SLICES_SHIFT));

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

    if (failures == 0) {
        printf("TEST PASSED\n");
    }
    return failures != 0;
}
