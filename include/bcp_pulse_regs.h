#ifndef BCP_PULSE_REGS_H
#define BCP_PULSE_REGS_H

#include <stdint.h>

/* byte addresses on the pulse processor's own AXI4-Lite port; every register is 32 bits */

/* access responses */
#define BCP_PULSE_RESP_OKAY 0x0u
#define BCP_PULSE_RESP_SLVERR 0x2u

/* control */
#define BCP_PULSE_ID 0x0000u
#define BCP_PULSE_ID_RESET 0x42435050u

#define BCP_PULSE_VERSION 0x0004u
#define BCP_PULSE_VERSION_RESET 0x00010000u

#define BCP_PULSE_CONTROL 0x0008u
#define BCP_PULSE_CONTROL_RESET 0x0u
#define BCP_PULSE_CONTROL_TIMING_RESYNC (1u << 0)

#define BCP_PULSE_STATUS 0x000Cu
#define BCP_PULSE_STATUS_RESET 0x0u
#define BCP_PULSE_STATUS_PHASE_SET (1u << 0)
#define BCP_PULSE_STATUS_COMMIT_ARMED (1u << 1)
#define BCP_PULSE_STATUS_COMMIT_PENDING (1u << 2)

#define BCP_PULSE_BUNCH 0x0010u
#define BCP_PULSE_BUNCH_RESET 0x0u
#define BCP_PULSE_BUNCH_MASK 0x00000FFFu

#define BCP_PULSE_TIMING_ERRORS 0x0014u
#define BCP_PULSE_TIMING_ERRORS_RESET 0x0u

#define BCP_PULSE_COMMIT_TARGET 0x0018u
#define BCP_PULSE_COMMIT_TARGET_RESET 0x0u
#define BCP_PULSE_COMMIT_TARGET_MASK 0x00000FFFu

#define BCP_PULSE_COMMIT_CTRL 0x001Cu
#define BCP_PULSE_COMMIT_CTRL_RESET 0x0u
#define BCP_PULSE_COMMIT_CTRL_ARM (1u << 0)
#define BCP_PULSE_COMMIT_CTRL_CANCEL (1u << 1)

#define BCP_PULSE_COMMIT_STATUS 0x0020u
#define BCP_PULSE_COMMIT_STATUS_RESET 0x0u
#define BCP_PULSE_COMMIT_STATUS_ARMED (1u << 0)
#define BCP_PULSE_COMMIT_STATUS_PENDING (1u << 1)
#define BCP_PULSE_COMMIT_STATUS_DONE_SHIFT 8u
#define BCP_PULSE_COMMIT_STATUS_DONE_MASK 0x0000FF00u

#define BCP_PULSE_ERROR_STATUS 0x0024u
#define BCP_PULSE_ERROR_STATUS_RESET 0x0u
#define BCP_PULSE_ERROR_TIMING (1u << 0)
#define BCP_PULSE_ERROR_BAD_CROSSING (1u << 1)
#define BCP_PULSE_ERROR_MARKED_FRAME (1u << 2)
#define BCP_PULSE_ERROR_DROPPED_FRAME (1u << 3)
#define BCP_PULSE_ERROR_ALL 0x0000000Fu

/* counters are 16 bits, saturate, and clear on any write */
#define BCP_PULSE_BAD_CROSSINGS 0x0028u
#define BCP_PULSE_MARKED_FRAMES 0x002Cu
#define BCP_PULSE_DROPPED_FRAMES 0x0030u
#define BCP_PULSE_COUNT_RESET 0x0u
#define BCP_PULSE_COUNT_MASK 0x0000FFFFu

#define BCP_PULSE_SAMPLE_PHASE 0x0034u
#define BCP_PULSE_SAMPLE_PHASE_RESET 0x0u
#define BCP_PULSE_SAMPLE_PHASE_MAX 9u

#define BCP_PULSE_SCRATCH 0x003Cu
#define BCP_PULSE_SCRATCH_RESET 0x0u

/* playback and spy */
#define BCP_PULSE_PLAY_CTRL 0x0100u
#define BCP_PULSE_PLAY_CTRL_RESET 0x0u
#define BCP_PULSE_PLAY_CTRL_ENABLE (1u << 0)

#define BCP_PULSE_PLAY_STATUS 0x0104u
#define BCP_PULSE_PLAY_STATUS_RESET 0x0u
#define BCP_PULSE_PLAY_STATUS_ACTIVE (1u << 0)

#define BCP_PULSE_PLAY_LENGTH 0x0108u
#define BCP_PULSE_PLAY_LENGTH_RESET 1u

#define BCP_PULSE_SPY_CTRL 0x0110u
#define BCP_PULSE_SPY_CTRL_RESET 0x0u
#define BCP_PULSE_SPY_CTRL_ARM (1u << 0)
#define BCP_PULSE_SPY_CTRL_STOP (1u << 1)

#define BCP_PULSE_SPY_START 0x0114u
#define BCP_PULSE_SPY_START_RESET 0x0u

#define BCP_PULSE_SPY_CROSSINGS 0x0118u
#define BCP_PULSE_SPY_CROSSINGS_RESET 1u

#define BCP_PULSE_SPY_STATUS 0x011Cu
#define BCP_PULSE_SPY_STATUS_RESET 0x0u
#define BCP_PULSE_SPY_STATUS_ARMED (1u << 0)
#define BCP_PULSE_SPY_STATUS_RUNNING (1u << 1)
#define BCP_PULSE_SPY_STATUS_DONE (1u << 2)
#define BCP_PULSE_SPY_STATUS_COUNT_SHIFT 8u
#define BCP_PULSE_SPY_STATUS_COUNT_MASK 0x00001F00u
#define BCP_PULSE_SPY_STATUS_BUNCH_SHIFT 16u
#define BCP_PULSE_SPY_STATUS_BUNCH_MASK 0x0FFF0000u

#define BCP_PULSE_MAX_CROSSINGS 25u

/* channel tables, shadowed; channel c is sample word c / 6, slot c % 6 */
#define BCP_PULSE_CHANNELS 48u
#define BCP_PULSE_CHANNEL_BASE 0x1000u
#define BCP_PULSE_CHANNEL_STRIDE 0x20u

#define BCP_PULSE_COEF_OFFSET 0x00u
#define BCP_PULSE_PEDESTAL_OFFSET 0x04u
#define BCP_PULSE_CALIB_OFFSET 0x08u
#define BCP_PULSE_SAT_OFFSET 0x0Cu
#define BCP_PULSE_CHANNEL_ENABLE_OFFSET 0x10u

#define BCP_PULSE_TAPS 5u
#define BCP_PULSE_COEF_SHIFT(tap) (6u * (unsigned)(tap))
#define BCP_PULSE_COEF_MASK 0x3Fu
#define BCP_PULSE_COEF_RESET 0x0A55F4C2u

#define BCP_PULSE_PEDESTAL_MASK 0x0007FFFFu
#define BCP_PULSE_PEDESTAL_RESET 2656u

#define BCP_PULSE_GAIN_MASK 0x00000FFFu
#define BCP_PULSE_NOISE_CUT_SHIFT 16u
#define BCP_PULSE_NOISE_CUT_MASK 0x03FF0000u
#define BCP_PULSE_CALIB_RESET 68u

#define BCP_PULSE_SAT_LOW_MASK 0x000003FFu
#define BCP_PULSE_SAT_HIGH_SHIFT 16u
#define BCP_PULSE_SAT_HIGH_MASK 0x03FF0000u
#define BCP_PULSE_SAT_RESET ((400u << BCP_PULSE_SAT_HIGH_SHIFT) | 60u)

#define BCP_PULSE_CHANNEL_ENABLE_RESET 1u

static inline uint32_t bcp_pulse_channel_reg(unsigned channel, uint32_t offset)
{
    return BCP_PULSE_CHANNEL_BASE + BCP_PULSE_CHANNEL_STRIDE * channel + offset;
}

/* coefficients are signed 6-bit values, tap 0 weighs sample n - 2 */
static inline uint32_t bcp_pulse_coef_value(int c0, int c1, int c2, int c3, int c4)
{
    return ((uint32_t)c0 & BCP_PULSE_COEF_MASK) << BCP_PULSE_COEF_SHIFT(0)
           | ((uint32_t)c1 & BCP_PULSE_COEF_MASK) << BCP_PULSE_COEF_SHIFT(1)
           | ((uint32_t)c2 & BCP_PULSE_COEF_MASK) << BCP_PULSE_COEF_SHIFT(2)
           | ((uint32_t)c3 & BCP_PULSE_COEF_MASK) << BCP_PULSE_COEF_SHIFT(3)
           | ((uint32_t)c4 & BCP_PULSE_COEF_MASK) << BCP_PULSE_COEF_SHIFT(4);
}

/* the pedestal field is 19-bit two's complement with bits 31:19 zero */
static inline uint32_t bcp_pulse_pedestal_field(int32_t pedestal)
{
    return (uint32_t)pedestal & BCP_PULSE_PEDESTAL_MASK;
}

static inline uint32_t bcp_pulse_calib_value(unsigned gain, unsigned noise_cut)
{
    return (gain & BCP_PULSE_GAIN_MASK)
           | ((uint32_t)noise_cut << BCP_PULSE_NOISE_CUT_SHIFT & BCP_PULSE_NOISE_CUT_MASK);
}

static inline uint32_t bcp_pulse_sat_value(unsigned sat_high, unsigned sat_low)
{
    return (sat_low & BCP_PULSE_SAT_LOW_MASK)
           | ((uint32_t)sat_high << BCP_PULSE_SAT_HIGH_SHIFT & BCP_PULSE_SAT_HIGH_MASK);
}

/* buffers; a 64-bit word is two registers, and a low-half playback write waits for the high half */
#define BCP_PULSE_BUF_LO_OFFSET 0x0u
#define BCP_PULSE_BUF_HI_OFFSET 0x4u

#define BCP_PULSE_PLAY_BUF_BASE 0x2000u
#define BCP_PULSE_PLAY_WORDS 200u
#define BCP_PULSE_SPY_SAMPLE_BASE 0x3000u
#define BCP_PULSE_SPY_SAMPLE_WORDS 200u
#define BCP_PULSE_SPY_FRAME_BASE 0x4000u
#define BCP_PULSE_SPY_FRAME_WORDS 250u

/* spy sample word bits 63:60 and spy frame word 9 bits 63:32 */
#define BCP_PULSE_SPY_VALID_BIT 60u
#define BCP_PULSE_SPY_SOF_BIT 61u
#define BCP_PULSE_SPY_PLAYED_BIT 62u
#define BCP_PULSE_SPY_MARKED_BIT 32u
#define BCP_PULSE_SPY_DROPPED_BIT 33u

static inline uint32_t bcp_pulse_play_buf_reg(unsigned word, uint32_t half)
{
    return BCP_PULSE_PLAY_BUF_BASE + 8u * word + half;
}

static inline uint32_t bcp_pulse_spy_sample_reg(unsigned word, uint32_t half)
{
    return BCP_PULSE_SPY_SAMPLE_BASE + 8u * word + half;
}

static inline uint32_t bcp_pulse_spy_frame_reg(unsigned word, uint32_t half)
{
    return BCP_PULSE_SPY_FRAME_BASE + 8u * word + half;
}

#endif
