#ifndef BTM_REGS_H
#define BTM_REGS_H

#include <stdint.h>

/*
 * Applying a configuration
 *   Write the SH_* registers and GROUP_DELAY[c], write the label of the target pulse to
 *   APPLY_LABEL, then set BTM_CTRL_APPLY_ARM. At the pulse with that label the whole shadow set
 *   becomes active at once and APPLY_DONE is raised, or the apply is refused, CONFIG_ERROR is
 *   raised and BTM_STATUS_REFUSED_* tell why. A pulse past the label also refuses. Either way the
 *   arm is cleared. After a start, a bank change or a stop, wait until BTM_STATUS_TRANSITION
 *   is clear before the next apply, a GROUP_DELAY write or a load of the previous bank.
 *
 * Loading coefficients
 *   For a bank write BANKn_CFG first. Write COEF_SELECT, then every coefficient to COEF_DATA with
 *   all byte strobes (L/2 words for a linear bank, L for minimum phase, 8192 for the prototype),
 *   then COEF_CRC and 1 to COEF_CHECK. The CRC is zlib's crc32 over the little-endian bytes of the
 *   words as written, so on a little-endian host crc32(0, (const void *)words, 4 * count). A
 *   passing check sets BTM_STATUS_*_VALID, a failing one raises CRC_ERROR. After a stop the
 *   stopped bank can be reloaded once its BTM_STATUS_BANKn_PROTECTED bit reads clear.
 *
 * 64-bit readouts
 *   Read CYCLE_LO before CYCLE_HI and TIMESTAMP_LO before TIMESTAMP_HI. The LO read latches the
 *   upper half, so the pair is one value.
 *
 * Pair readout
 *   Write the channel and select to PAIR_READ with byte lanes 0 and 1 strobed. Leave at least one
 *   idle bus cycle before the setup of the PAIR_READ_DATA read, which then returns the new value.
 *
 * Test counts
 *   A COUNT_SELECT write takes a snapshot of the stream's two counts, so COUNT_CLIP and
 *   COUNT_INSTABILITY read afterwards are one coherent pair.
 *
 * Bus timing
 *   Reads have one wait state (GROUP_DELAY reads two, or more while the engine uses the RAM),
 *   writes none, and the test window at 0x200 one for both. Every GROUP_DELAY access also waits
 *   while the table is cleared after reset, NumChannels cycles with BTM_STATUS_GROUP_DELAY_INIT
 *   set. COEF_DATA needs all four byte strobes and GROUP_DELAY strobes 2:0. An unmapped
 *   address, a write to a read-only register and a refused write end with PSLVERR and change
 *   nothing.
 *
 * PTP clock
 *   Read PTP_TIME_NS first, it latches the whole time for PTP_TIME_SEC_LO, PTP_TIME_SEC_HI and
 *   PTP_TIME_FRAC. Read a capture entry's other words before PTP_CAPTURE_SEC_HI, whose read pops
 *   it. PTP_STEP, PTP_ADDEND and PTP_SYNC wait for the next boundary of the pulse period and take
 *   effect together there (PTP_APPLIED). A set and a TIME_SOURCE write need the data path
 *   stopped, and NEXT_LABEL is refused while TIME_SOURCE selects PTP.
 *
 * Records
 *   Take each tdata beat as one uint64_t. When the first record of a configuration is dropped,
 *   the next one carries GAP but not EPOCH, so detect an epoch by a change of
 *   BTM_RECORD_GENERATION.
 */

/* register offsets and access (SH is shadowed, applied at an epoch) */
#define BTM_REG_ID                   0x000u  /* RO */
#define BTM_REG_BUILD                0x004u  /* RO */
#define BTM_REG_CTRL                 0x008u  /* RW */
#define BTM_REG_APPLY_LABEL          0x00Cu  /* RW */
#define BTM_REG_SH_RUN               0x010u  /* SH */
#define BTM_REG_SH_RATE              0x014u  /* SH */
#define BTM_REG_SH_BANK              0x018u  /* SH */
#define BTM_REG_SH_PHASE             0x01Cu  /* SH */
#define BTM_REG_SH_PULSE_PERIOD      0x020u  /* SH */
#define BTM_REG_ACTIVE0              0x024u  /* RO */
#define BTM_REG_ACTIVE1              0x028u  /* RO */
#define BTM_REG_STATUS               0x030u  /* RO */
#define BTM_REG_IRQ_STATUS           0x034u  /* W1C */
#define BTM_REG_IRQ_ENABLE           0x038u  /* RW */
#define BTM_REG_ERROR_INFO           0x03Cu  /* W1C */
#define BTM_REG_CYCLE_LO             0x040u  /* RO */
#define BTM_REG_CYCLE_HI             0x044u  /* RO */
#define BTM_REG_TIMESTAMP_LO         0x048u  /* RO */
#define BTM_REG_TIMESTAMP_HI         0x04Cu  /* RO */
#define BTM_REG_LAST_LABEL           0x050u  /* RO */
#define BTM_REG_NEXT_LABEL           0x054u  /* RW */
#define BTM_REG_WINDOW               0x058u  /* RW */
#define BTM_REG_MISS_LIMIT           0x05Cu  /* RW */
#define BTM_REG_GLITCH_COUNT         0x060u  /* RO */
#define BTM_REG_MISSED_COUNT         0x064u  /* RO */
#define BTM_REG_TIME_STATUS          0x068u  /* RO */
#define BTM_REG_LOCAL_START          0x06Cu  /* RO */
#define BTM_REG_PHASE_ERROR          0x070u  /* RO */
#define BTM_REG_FREQ_ERROR           0x074u  /* RO */
#define BTM_REG_DRIFT                0x078u  /* RO */
#define BTM_REG_SLEW_REMAINING       0x07Cu  /* RO */
#define BTM_REG_CAPTURE              0x080u  /* RW */
#define BTM_REG_INST_RUN_LIMIT       0x084u  /* RW */
#define BTM_REG_INST_DENSITY_WINDOW  0x088u  /* RW */
#define BTM_REG_INST_DENSITY_LIMITS  0x08Cu  /* RW */
#define BTM_REG_RESET_WIDTH          0x090u  /* RW */
#define BTM_REG_BLANKING             0x094u  /* RW */
#define BTM_REG_RESET_CTRL           0x098u  /* RW */
#define BTM_REG_RESET_PULSE          0x09Cu  /* WO */
#define BTM_REG_INSTABILITY_COUNT    0x0A0u  /* RO */
#define BTM_REG_INSTABILITY_LAST     0x0A4u  /* RO */
#define BTM_REG_PAIR_CROSSFADE       0x0B0u  /* RW */
#define BTM_REG_PAIR_DISAGREE_LIMIT  0x0B4u  /* RW */
#define BTM_REG_PAIR_DISAGREE_TIME   0x0B8u  /* RW */
#define BTM_REG_PAIR_LMS_STEP        0x0BCu  /* RW */
#define BTM_REG_PAIR_LMS_ENERGY      0x0C0u  /* RW */
#define BTM_REG_PAIR_LMS_SLOPE       0x0C4u  /* RW */
#define BTM_REG_PAIR_LMS_UPD_LIMIT   0x0C8u  /* RW */
#define BTM_REG_PAIR_LMS_RES_LIMIT   0x0CCu  /* RW */
#define BTM_REG_PAIR_LMS_COUNT       0x0D0u  /* RW */
#define BTM_REG_PAIR_READ            0x0D4u  /* RW */
#define BTM_REG_PAIR_READ_DATA       0x0D8u  /* RO */
#define BTM_REG_BANK0_CFG            0x100u  /* RW */
#define BTM_REG_BANK0_DELAY          0x104u  /* RW */
#define BTM_REG_BANK1_CFG            0x108u  /* RW */
#define BTM_REG_BANK1_DELAY          0x10Cu  /* RW */
#define BTM_REG_BANK_CFG(n)          (0x100u + 8u * (n))
#define BTM_REG_BANK_DELAY(n)        (0x104u + 8u * (n))
#define BTM_REG_COEF_SELECT          0x110u  /* RW */
#define BTM_REG_COEF_DATA            0x114u  /* WO */
#define BTM_REG_COEF_ADDR            0x118u  /* RO */
#define BTM_REG_COEF_CRC             0x11Cu  /* RW */
#define BTM_REG_COEF_CHECK           0x120u  /* WO */
#define BTM_REG_COEF_CRC_ACTUAL      0x124u  /* RO */
#define BTM_REG_GAP_COUNT            0x140u  /* RO */
#define BTM_REG_CONFIG_ERROR_COUNT   0x144u  /* RO */
#define BTM_REG_RECORD_COUNT         0x148u  /* RO */
#define BTM_REG_COUNTER_CLEAR        0x14Cu  /* WO */
#define BTM_REG_GAIN_TRACK_PHASE     0x180u  /* RW */
#define BTM_REG_GAIN_TRACK_FREQ      0x184u  /* RW */
#define BTM_REG_GAIN_TRACK_DRIFT     0x188u  /* RW */
#define BTM_REG_GAIN_ACQ_PHASE       0x18Cu  /* RW */
#define BTM_REG_GAIN_ACQ_FREQ        0x190u  /* RW */
#define BTM_REG_GAIN_ACQ_DRIFT       0x194u  /* RW */
#define BTM_REG_SETTLE_LIMIT         0x198u  /* RW */
#define BTM_REG_SETTLE_COUNT         0x19Cu  /* RW */
#define BTM_REG_STEP_THRESHOLD       0x1A0u  /* RW */
#define BTM_REG_SLEW_RATE            0x1A4u  /* RW */
#define BTM_REG_SLEW_LIMIT           0x1A8u  /* RW */
#define BTM_REG_BIAS_LIMIT           0x1ACu  /* RW */
#define BTM_REG_LOCK_COUNT           0x1B0u  /* RW */
#define BTM_REG_TEST_CTRL            0x200u  /* RW */
#define BTM_REG_TEST_AMPLITUDE       0x204u  /* RW */
#define BTM_REG_TEST_PERIOD          0x208u  /* RW */
#define BTM_REG_TEST_FREQ            0x20Cu  /* RW */
#define BTM_REG_TEST_START           0x210u  /* RO */
#define BTM_REG_TEST_STATUS          0x214u  /* RO */
#define BTM_REG_TEST_MASK(m)         (0x220u + 4u * (m))  /* RW */
#define BTM_REG_DAC_CTRL             0x240u  /* RW */
#define BTM_REG_COUNT_SELECT         0x250u  /* RW */
#define BTM_REG_COUNT_CLIP           0x254u  /* RO */
#define BTM_REG_COUNT_INSTABILITY    0x258u  /* RO */
#define BTM_REG_COUNT_CLEAR          0x25Cu  /* WO */
#define BTM_REG_COUNT_STATUS         0x260u  /* RO */
#define BTM_REG_PTP_TIME_NS          0x300u  /* RO */
#define BTM_REG_PTP_TIME_SEC_LO      0x304u  /* RO */
#define BTM_REG_PTP_TIME_SEC_HI      0x308u  /* RO */
#define BTM_REG_PTP_TIME_FRAC        0x30Cu  /* RO */
#define BTM_REG_PTP_SET_NS           0x310u  /* RW */
#define BTM_REG_PTP_SET_SEC_LO       0x314u  /* RW */
#define BTM_REG_PTP_SET_SEC_HI       0x318u  /* RW */
#define BTM_REG_PTP_COMMAND          0x31Cu  /* WO */
#define BTM_REG_PTP_STEP             0x320u  /* RW */
#define BTM_REG_PTP_ADDEND           0x324u  /* RW */
#define BTM_REG_PTP_SYNC             0x328u  /* RW */
#define BTM_REG_PTP_STATUS           0x32Cu  /* RO */
#define BTM_REG_PTP_ADDEND_ACTIVE    0x330u  /* RO */
#define BTM_REG_PTP_EVENT_ENABLE     0x334u  /* RW */
#define BTM_REG_PTP_CAPTURE_INFO     0x338u  /* RO */
#define BTM_REG_PTP_CAPTURE_FRAC     0x33Cu  /* RO */
#define BTM_REG_PTP_CAPTURE_NS       0x340u  /* RO */
#define BTM_REG_PTP_CAPTURE_SEC_LO   0x344u  /* RO */
#define BTM_REG_PTP_CAPTURE_SEC_HI   0x348u  /* RO */
#define BTM_REG_PTP_LOST0            0x34Cu  /* RO */
#define BTM_REG_PTP_LOST1            0x350u  /* RO */
#define BTM_REG_TIME_SOURCE          0x354u  /* RW */
#define BTM_REG_GROUP_DELAY(c)       (0x400u + 4u * (c))  /* SH, RAM */

#define BTM_ID_VALUE                 0x42544D01u

/* reset values, none for BUILD, CYCLE_LO and the inputs LOCAL_START to SLEW_REMAINING */
#define BTM_DEFAULT_ID               BTM_ID_VALUE
#define BTM_DEFAULT_CTRL             0u
#define BTM_DEFAULT_APPLY_LABEL      0u
#define BTM_DEFAULT_SH_RUN           0u
#define BTM_DEFAULT_SH_RATE          0u
#define BTM_DEFAULT_SH_BANK          0u
#define BTM_DEFAULT_SH_PHASE         200u
#define BTM_DEFAULT_SH_PULSE_PERIOD  1000u
#define BTM_DEFAULT_ACTIVE0          0x03E80000u
#define BTM_DEFAULT_ACTIVE1          200u
#define BTM_DEFAULT_STATUS           0u
#define BTM_DEFAULT_IRQ_STATUS       0u
#define BTM_DEFAULT_IRQ_ENABLE       0u
#define BTM_DEFAULT_ERROR_INFO       0u
#define BTM_DEFAULT_CYCLE_HI         0u
#define BTM_DEFAULT_TIMESTAMP_LO     0u
#define BTM_DEFAULT_TIMESTAMP_HI     0u
#define BTM_DEFAULT_LAST_LABEL       0u
#define BTM_DEFAULT_NEXT_LABEL       0u
#define BTM_DEFAULT_WINDOW           40960u  /* 100 us */
#define BTM_DEFAULT_MISS_LIMIT       3u
#define BTM_DEFAULT_GLITCH_COUNT     0u
#define BTM_DEFAULT_MISSED_COUNT     0u
#define BTM_DEFAULT_TIME_STATUS      0u
#define BTM_DEFAULT_CAPTURE          0x00640064u  /* A 100, B 100 */
#define BTM_DEFAULT_INST_RUN_LIMIT   64u
#define BTM_DEFAULT_INST_DENSITY_WINDOW 16u
#define BTM_DEFAULT_INST_DENSITY_LIMITS 0x00F4000Cu  /* 12 to 244 */
#define BTM_DEFAULT_RESET_WIDTH      100u
#define BTM_DEFAULT_BLANKING         64u
#define BTM_DEFAULT_RESET_CTRL       0u
#define BTM_DEFAULT_RESET_PULSE      0u
#define BTM_DEFAULT_INSTABILITY_COUNT 0u
#define BTM_DEFAULT_INSTABILITY_LAST 0u
#define BTM_DEFAULT_PAIR_CROSSFADE   64u
#define BTM_DEFAULT_PAIR_DISAGREE_LIMIT 0x00080000u
#define BTM_DEFAULT_PAIR_DISAGREE_TIME 256u
#define BTM_DEFAULT_PAIR_READ        0u
#define BTM_DEFAULT_PAIR_READ_DATA   0u
#define BTM_DEFAULT_BANK0_CFG        64u  /* linear */
#define BTM_DEFAULT_BANK0_DELAY      0u
#define BTM_DEFAULT_BANK1_CFG        64u  /* linear */
#define BTM_DEFAULT_BANK1_DELAY      0u
#define BTM_DEFAULT_COEF_SELECT      BTM_COEF_TARGET_NONE
#define BTM_DEFAULT_COEF_DATA        0u
#define BTM_DEFAULT_COEF_ADDR        0u
#define BTM_DEFAULT_COEF_CRC         0u
#define BTM_DEFAULT_COEF_CHECK       0u
#define BTM_DEFAULT_COEF_CRC_ACTUAL  0u
#define BTM_DEFAULT_GAP_COUNT        0u
#define BTM_DEFAULT_CONFIG_ERROR_COUNT 0u
#define BTM_DEFAULT_RECORD_COUNT     0u
#define BTM_DEFAULT_COUNTER_CLEAR    0u
#define BTM_DEFAULT_TEST_CTRL        0u
#define BTM_DEFAULT_TEST_AMPLITUDE   0u
#define BTM_DEFAULT_TEST_PERIOD      64u
#define BTM_DEFAULT_TEST_FREQ        0x04000000u  /* 1 kHz */
#define BTM_DEFAULT_TEST_START       0u
#define BTM_DEFAULT_TEST_STATUS      0u
#define BTM_DEFAULT_TEST_MASK        0u
#define BTM_DEFAULT_DAC_CTRL         0u
#define BTM_DEFAULT_COUNT_SELECT     0u
#define BTM_DEFAULT_COUNT_CLIP       0u
#define BTM_DEFAULT_COUNT_INSTABILITY 0u
#define BTM_DEFAULT_COUNT_CLEAR      0u
#define BTM_DEFAULT_COUNT_STATUS     0u
#define BTM_DEFAULT_PTP_TIME_NS      0u
#define BTM_DEFAULT_PTP_TIME_SEC_LO  0u
#define BTM_DEFAULT_PTP_TIME_SEC_HI  0u
#define BTM_DEFAULT_PTP_TIME_FRAC    0u
#define BTM_DEFAULT_PTP_SET_NS       0u
#define BTM_DEFAULT_PTP_SET_SEC_LO   0u
#define BTM_DEFAULT_PTP_SET_SEC_HI   0u
#define BTM_DEFAULT_PTP_COMMAND      0u
#define BTM_DEFAULT_PTP_STEP         0u
#define BTM_DEFAULT_PTP_ADDEND       BTM_PTP_ADDEND_NOMINAL
#define BTM_DEFAULT_PTP_SYNC         0u
#define BTM_DEFAULT_PTP_STATUS       0u
#define BTM_DEFAULT_PTP_ADDEND_ACTIVE BTM_PTP_ADDEND_NOMINAL
#define BTM_DEFAULT_PTP_EVENT_ENABLE 0u
#define BTM_DEFAULT_PTP_CAPTURE_INFO 0u
#define BTM_DEFAULT_PTP_CAPTURE_FRAC 0u
#define BTM_DEFAULT_PTP_CAPTURE_NS   0u
#define BTM_DEFAULT_PTP_CAPTURE_SEC_LO 0u
#define BTM_DEFAULT_PTP_CAPTURE_SEC_HI 0u
#define BTM_DEFAULT_PTP_LOST0        0u
#define BTM_DEFAULT_PTP_LOST1        0u
#define BTM_DEFAULT_TIME_SOURCE      BTM_TIME_SOURCE_GPS
#define BTM_DEFAULT_GROUP_DELAY      0u

/* BUILD */
#define BTM_BUILD_CHANNELS_SHIFT     0
#define BTM_BUILD_CHANNELS_MASK      0x000000FFu
#define BTM_BUILD_MODULATORS_SHIFT   8
#define BTM_BUILD_MODULATORS_MASK    0x00000300u
#define BTM_BUILD_MAX_TAPS_SHIFT     16
#define BTM_BUILD_MAX_TAPS_MASK      0x01FF0000u

/* CTRL */
#define BTM_CTRL_APPLY_ARM           (1u << 0)
#define BTM_CTRL_APPLY_CANCEL        (1u << 1)

/* shadow registers */
#define BTM_SH_RUN_MASK              0x00000001u
#define BTM_SH_RATE_MASK             0x00000007u
#define BTM_SH_RATE_MAX              4u
#define BTM_SH_BANK_MASK             0x00000001u
#define BTM_SH_PHASE_MASK            0x000001FFu
#define BTM_SH_PHASE_MAX             399u
#define BTM_SH_PULSE_PERIOD_MASK     0x000003FFu
#define BTM_SH_PULSE_PERIOD_MAX      1000u

/* ACTIVE0 and ACTIVE1 */
#define BTM_ACTIVE0_RUN              (1u << 0)
#define BTM_ACTIVE0_RATE_SHIFT       4
#define BTM_ACTIVE0_RATE_MASK        0x00000070u
#define BTM_ACTIVE0_BANK             (1u << 8)
#define BTM_ACTIVE0_GENERATION       (1u << 12)
#define BTM_ACTIVE0_PERIOD_SHIFT     16
#define BTM_ACTIVE0_PERIOD_MASK      0x03FF0000u
#define BTM_ACTIVE1_PHASE_MASK       0x000001FFu

/* STATUS */
#define BTM_STATUS_APPLY_ARMED          (1u << 0)
#define BTM_STATUS_TRANSITION           (1u << 1)
#define BTM_STATUS_BANK0_VALID          (1u << 2)
#define BTM_STATUS_BANK1_VALID          (1u << 3)
#define BTM_STATUS_PROTOTYPE_VALID      (1u << 4)
#define BTM_STATUS_BANK0_PROTECTED      (1u << 5)
#define BTM_STATUS_BANK1_PROTECTED      (1u << 6)
#define BTM_STATUS_PROTOTYPE_PROTECTED  (1u << 7)
#define BTM_STATUS_GROUP_DELAY_INIT     (1u << 8)
#define BTM_STATUS_FRAMER_GENERATION    (1u << 9)
#define BTM_STATUS_REFUSED_NOT_WHOLE    (1u << 16)
#define BTM_STATUS_REFUSED_RATE         (1u << 17)
#define BTM_STATUS_REFUSED_BANK         (1u << 18)
#define BTM_STATUS_REFUSED_TRANSITION   (1u << 19)
#define BTM_STATUS_REFUSED_LATE         (1u << 20)
#define BTM_STATUS_REFUSED_PTP_PERIOD   (1u << 21)
#define BTM_STATUS_REFUSED_PTP_GRID     (1u << 22)
#define BTM_STATUS_REFUSED_MASK         0x007F0000u

/* IRQ_STATUS and IRQ_ENABLE */
#define BTM_IRQ_PULSE                (1u << 0)
#define BTM_IRQ_APPLY_DONE           (1u << 1)
#define BTM_IRQ_CONFIG_ERROR         (1u << 2)
#define BTM_IRQ_CRC_ERROR            (1u << 3)
#define BTM_IRQ_GLITCH               (1u << 4)
#define BTM_IRQ_MISSED_PULSE         (1u << 5)
#define BTM_IRQ_HOLDOVER             (1u << 6)
#define BTM_IRQ_STEP                 (1u << 7)
#define BTM_IRQ_INSTABILITY          (1u << 8)
#define BTM_IRQ_PAIR_FALLBACK        (1u << 9)
#define BTM_IRQ_GAP                  (1u << 10)
#define BTM_IRQ_INTERNAL_ERROR       (1u << 11)
#define BTM_IRQ_LOCK_LOST            (1u << 12)
#define BTM_IRQ_PTP_CAPTURE          (1u << 13)
#define BTM_IRQ_PTP_LOST             (1u << 14)
#define BTM_IRQ_PTP_APPLIED          (1u << 15)
#define BTM_IRQ_ALL                  0x0000FFFFu

/* ERROR_INFO, one sticky bit per unit */
#define BTM_ERROR_MODIF              (1u << 0)
#define BTM_ERROR_SINC               (1u << 1)
#define BTM_ERROR_DROOP              (1u << 2)
#define BTM_ERROR_HALFBAND           (1u << 3)
#define BTM_ERROR_PAIR               (1u << 4)
#define BTM_ERROR_FINAL              (1u << 5)
#define BTM_ERROR_FRAMER             (1u << 6)
#define BTM_ERROR_RESAMPLER          (1u << 7)
#define BTM_ERROR_TOKEN              (1u << 8)
#define BTM_ERROR_ALL                0x000001FFu

/* WINDOW, cycles, refused above this */
#define BTM_WINDOW_MASK              0x0001FFFFu
#define BTM_WINDOW_MAX               131071u

/* MISS_LIMIT */
#define BTM_MISS_LIMIT_MASK          0x000000FFu

/* TIME_STATUS */
#define BTM_TIME_TRACKING            (1u << 0)
#define BTM_TIME_HOLDOVER            (1u << 1)
#define BTM_TIME_LOCKED              (1u << 2)
#define BTM_TIME_SLEWING             (1u << 3)
#define BTM_TIME_MODE_SHIFT          4
#define BTM_TIME_MODE_MASK           0x00000030u
#define BTM_TIME_MODE_IDLE           0u
#define BTM_TIME_MODE_ACQUIRE        1u
#define BTM_TIME_MODE_TRACK          2u
#define BTM_TIME_MODE_HOLDOVER       3u

/*
 * Servo readouts, signed two's complement, saturated by the servo. A modulator period is
 * 976.5625 ns and a base tick 62.5 us.
 *   PHASE_ERROR     2^-24 periods (about 58.2 fs)
 *   FREQ_ERROR      tick length minus 64 periods, 2^-36 periods per base tick, so the
 *                   oscillator's relative error is FREQ_ERROR x 2^-42
 *   DRIFT           2^-48 periods per base tick, per pulse interval
 *   SLEW_REMAINING  2^-24 periods
 */
#define BTM_PHASE_ERROR_FRACTION_BITS     24
#define BTM_FREQ_ERROR_RELATIVE_BITS      42
#define BTM_DRIFT_FRACTION_BITS           48
#define BTM_SLEW_REMAINING_FRACTION_BITS  24

/* servo settings: a gain is mantissa x 2^-shift */
#define BTM_GAIN_MANTISSA_SHIFT      0
#define BTM_GAIN_MANTISSA_MASK       0x0000FFFFu
#define BTM_GAIN_SHIFT_SHIFT         16
#define BTM_GAIN_SHIFT_MASK          0x003F0000u
#define BTM_GAIN(mantissa, shift)    (((uint32_t)(shift) << 16) | (uint32_t)(mantissa))
#define BTM_SETTLE_COUNT_MASK        0x000000FFu
#define BTM_LOCK_COUNT_MASK          0x0000FFFFu
#define BTM_SLEW_LIMIT_MASK          0x003FFFFFu
#define BTM_SLEW_LIMIT_MAX           3518437u
#define BTM_SETTLE_LIMIT_FRACTION_BITS   32
#define BTM_STEP_THRESHOLD_FRACTION_BITS 16
#define BTM_SLEW_RATE_FRACTION_BITS      40
#define BTM_SLEW_LIMIT_FRACTION_BITS     32
#define BTM_BIAS_LIMIT_FRACTION_BITS     32

/* servo defaults, for 1 s pulses */
#define BTM_DEFAULT_GAIN_TRACK_PHASE BTM_GAIN(37749u, 19u)
#define BTM_DEFAULT_GAIN_TRACK_FREQ  BTM_GAIN(41232u, 38u)
#define BTM_DEFAULT_GAIN_TRACK_DRIFT BTM_GAIN(35184u, 43u)
#define BTM_DEFAULT_GAIN_ACQ_PHASE   BTM_GAIN(52429u, 18u)
#define BTM_DEFAULT_GAIN_ACQ_FREQ    BTM_GAIN(42950u, 35u)
#define BTM_DEFAULT_GAIN_ACQ_DRIFT   BTM_GAIN(34360u, 39u)
#define BTM_DEFAULT_SETTLE_LIMIT     263882791u /* 60 ns */
#define BTM_DEFAULT_SETTLE_COUNT     32u
#define BTM_DEFAULT_STEP_THRESHOLD   671089u   /* 10 us */
#define BTM_DEFAULT_SLEW_RATE        7036874u  /* 100 ns/s */
#define BTM_DEFAULT_SLEW_LIMIT       3518437u  /* 0.8 ns */
#define BTM_DEFAULT_BIAS_LIMIT       13194140u /* 3.0 ns */
#define BTM_DEFAULT_LOCK_COUNT       256u

/* CAPTURE */
#define BTM_CAPTURE_A_SHIFT          0
#define BTM_CAPTURE_A_MASK           0x000001FFu
#define BTM_CAPTURE_B_SHIFT          16
#define BTM_CAPTURE_B_MASK           0x01FF0000u

/* modulator instability */
#define BTM_INST_RUN_LIMIT_MASK      0x0000FFFFu
#define BTM_INST_DENSITY_WINDOW_MASK 0x000000FFu
#define BTM_INST_DENSITY_LOW_SHIFT   0
#define BTM_INST_DENSITY_LOW_MASK    0x00000FFFu
#define BTM_INST_DENSITY_HIGH_SHIFT  16
#define BTM_INST_DENSITY_HIGH_MASK   0x0FFF0000u
#define BTM_RESET_WIDTH_MASK         0x0000FFFFu
#define BTM_BLANKING_MASK            0x0000FFFFu
#define BTM_RESET_CTRL_AUTO_RESET    (1u << 0)
#define BTM_RESET_PULSE_STREAM_MASK  0x000000FFu
#define BTM_INSTABILITY_LAST_MASK    0x000000FFu

/* combiner */
#define BTM_PAIR_CROSSFADE_MASK      0x0000FFFFu
#define BTM_PAIR_DISAGREE_LIMIT_MASK 0x00FFFFFFu
#define BTM_PAIR_DISAGREE_TIME_MASK  0x0000FFFFu

/* pair estimator */
#define BTM_PAIR_LMS_MU_GAIN_SHIFT   0
#define BTM_PAIR_LMS_MU_GAIN_MASK    0x0000000Fu
#define BTM_PAIR_LMS_MU_DELAY_SHIFT  4
#define BTM_PAIR_LMS_MU_DELAY_MASK   0x000000F0u
#define BTM_PAIR_LMS_ENERGY_SHIFT_SHIFT 8
#define BTM_PAIR_LMS_ENERGY_SHIFT_MASK  0x00000F00u
#define BTM_PAIR_LMS_METRIC_SHIFT_SHIFT 12
#define BTM_PAIR_LMS_METRIC_SHIFT_MASK  0x0000F000u
#define BTM_PAIR_LMS_LIMIT_MASK      0x7FFFFFFFu
#define BTM_PAIR_LMS_COUNT_MASK      0x0000FFFFu
#define BTM_DEFAULT_PAIR_LMS_STEP    0x00006686u
#define BTM_DEFAULT_PAIR_LMS_ENERGY  2048u
#define BTM_DEFAULT_PAIR_LMS_SLOPE   256u
#define BTM_DEFAULT_PAIR_LMS_UPD_LIMIT 8192u
#define BTM_DEFAULT_PAIR_LMS_RES_LIMIT 16384u
#define BTM_DEFAULT_PAIR_LMS_COUNT   1024u
#define BTM_PAIR_READ_CHANNEL_MASK   0x0000007Fu
#define BTM_PAIR_READ_SELECT_SHIFT   8
#define BTM_PAIR_READ_SELECT_MASK    0x00000300u
#define BTM_PAIR_READ_PENDING        (1u << 31)
#define BTM_PAIR_READ_TRIM           0u  /* signed, 2^-24 periods */
#define BTM_PAIR_READ_GAIN           1u  /* signed Q2.22 */
#define BTM_PAIR_READ_STATUS         2u
#define BTM_PAIR_STATUS_CONVERGED    (1u << 0)
#define BTM_PAIR_STATUS_ENERGY_OK    (1u << 1)
#define BTM_PAIR_STATUS_SLOPE_OK     (1u << 2)
#define BTM_PAIR_STATUS_FLAGGED      (1u << 3)

/* BANKn_CFG and BANKn_DELAY */
#define BTM_BANK_CFG_LENGTH_SHIFT    0
#define BTM_BANK_CFG_LENGTH_MASK     0x000001FFu
#define BTM_BANK_CFG_MINIMUM_PHASE   (1u << 16)
#define BTM_BANK_DELAY_MASK          0x00FFFFFFu
#define BTM_BANK_DELAY_FRACTION_BITS 16

/* coefficient port */
#define BTM_COEF_SELECT_MASK         0x00000003u
#define BTM_COEF_TARGET_BANK0        0u
#define BTM_COEF_TARGET_BANK1        1u
#define BTM_COEF_TARGET_PROTOTYPE    2u
#define BTM_COEF_TARGET_NONE         3u
#define BTM_COEF_DATA_MASK           0x00FFFFFFu
#define BTM_COEF_ADDR_MASK           0x00003FFFu
#define BTM_COEF_CHECK_GO            (1u << 0)
#define BTM_PROTOTYPE_WORDS          8192u
#define BTM_COEF_PORT_ADDR_BITS      13

/* COUNTER_CLEAR */
#define BTM_COUNTER_CLEAR_ALL        (1u << 0)

/* TEST_CTRL, a write restarts the sequence */
#define BTM_TEST_CTRL_MODE_SHIFT     0
#define BTM_TEST_CTRL_MODE_MASK      0x00000003u
#define BTM_TEST_CTRL_ENABLE         (1u << 4)
#define BTM_TEST_MODE_PULSE          0u
#define BTM_TEST_MODE_STEP           1u
#define BTM_TEST_MODE_SINE           2u

/* test signal */
#define BTM_TEST_AMPLITUDE_MASK      0x007FFFFFu
#define BTM_TEST_PERIOD_MASK         0x00FFFFFFu  /* words, 0 is refused */
#define BTM_TEST_START_MASK          0x0FFFFFFFu
#define BTM_TEST_WORD_RATE_HZ        64000u  /* f = TEST_FREQ x 64,000 / 2^32 Hz */
#define BTM_TEST_MASK_WORDS          8u

/* TEST_STATUS */
#define BTM_TEST_STATUS_RESTART_PENDING     (1u << 0)
#define BTM_TEST_STATUS_DAC_RESTART_PENDING (1u << 1)
#define BTM_TEST_STATUS_INJECTING           (1u << 2)
#define BTM_TEST_STATUS_DAC_RUNNING         (1u << 3)

/* DAC_CTRL, a write restarts the DAC */
#define BTM_DAC_CTRL_ENABLE          (1u << 0)

/* per-stream counts */
#define BTM_COUNT_SELECT_MASK        0x000000FFu
#define BTM_COUNT_CLIP_MASK          0x0000FFFFu
#define BTM_COUNT_INSTABILITY_MASK   0x0000FFFFu
#define BTM_COUNT_CLEAR_STREAM       (1u << 0)
#define BTM_COUNT_CLEAR_ALL          (1u << 1)
#define BTM_COUNT_STATUS_CLEARING    (1u << 0)
#define BTM_COUNT_STATUS_LOST        (1u << 1)

/* GROUP_DELAY[c] */
#define BTM_GROUP_DELAY_MASK         0x00FFFFFFu
#define BTM_GROUP_DELAY_MAX          0x0007FFFFu
#define BTM_GROUP_DELAY_FRACTION_BITS 16

/* PTP clock time: 48-bit seconds, nanoseconds below 10^9, 32-bit fraction of a ns */
#define BTM_PTP_TIME_NS_MASK         0x3FFFFFFFu
#define BTM_PTP_TIME_SEC_HI_MASK     0x0000FFFFu
#define BTM_PTP_SET_NS_MASK          0x3FFFFFFFu
#define BTM_PTP_SET_NS_MAX           999999999u
#define BTM_PTP_SET_SEC_HI_MASK      0x0000FFFFu
#define BTM_PTP_COMMAND_SET          (1u << 0)

/* PTP_STEP in signed ns, PTP_ADDEND as the fraction of a ns per cycle above an implied 2 ns */
#define BTM_PTP_STEP_LIMIT           1000000000
#define BTM_PTP_ADDEND_WHOLE_NS      2u
#define BTM_PTP_ADDEND_NOMINAL       0x71000000u  /* 2.44140625 ns, one cycle */
#define BTM_PTP_ADDEND_MIN           0x70B00000u  /* -500 ppm */
#define BTM_PTP_ADDEND_MAX           0x71500000u  /* +500 ppm */
#define BTM_PTP_SYNC_SYNCHRONIZED    (1u << 0)

/* PTP_STATUS */
#define BTM_PTP_STATUS_STEP_PENDING     (1u << 0)
#define BTM_PTP_STATUS_ADDEND_PENDING   (1u << 1)
#define BTM_PTP_STATUS_SYNC_PENDING     (1u << 2)
#define BTM_PTP_STATUS_SYNCHRONIZED     (1u << 3)
#define BTM_PTP_STATUS_SOURCE_PTP       (1u << 4)
#define BTM_PTP_STATUS_ENTRIES_SHIFT    8
#define BTM_PTP_STATUS_ENTRIES_MASK     0x00001F00u

/* capture inputs: 0 received event frames, 1 sent event frames */
#define BTM_PTP_EVENT_ENABLE_INPUT0  (1u << 0)
#define BTM_PTP_EVENT_ENABLE_INPUT1  (1u << 1)
#define BTM_PTP_CAPTURE_INFO_VALID   (1u << 0)
#define BTM_PTP_CAPTURE_INFO_INPUT   (1u << 1)
#define BTM_PTP_CAPTURE_INFO_LOST    (1u << 2)
#define BTM_PTP_CAPTURE_INFO_LOST0_SHIFT 8
#define BTM_PTP_CAPTURE_INFO_LOST0_MASK  0x0000FF00u  /* saturates at 255 */
#define BTM_PTP_CAPTURE_INFO_LOST1_SHIFT 16
#define BTM_PTP_CAPTURE_INFO_LOST1_MASK  0x00FF0000u  /* saturates at 255 */
#define BTM_PTP_CAPTURE_FRAC_MASK    0x0000FFFFu  /* 2^-16 ns */
#define BTM_PTP_CAPTURE_NS_MASK      0x3FFFFFFFu
#define BTM_PTP_CAPTURE_SEC_HI_MASK  0x0000FFFFu

/* TIME_SOURCE */
#define BTM_TIME_SOURCE_GPS          0u
#define BTM_TIME_SOURCE_PTP          (1u << 0)

/* record layout, in 64-bit beats */
#define BTM_RECORD_HEADER_BEATS      2u
#define BTM_RECORD_BEATS(channels)   (2u + ((channels) + 7u) / 8u + ((channels) + 1u) / 2u)
#define BTM_RECORD_STATUS_BEAT(c)    (2u + (c) / 8u)
#define BTM_RECORD_STATUS_SHIFT(c)   (8u * ((c) % 8u))
#define BTM_RECORD_STATUS_MASK(c)    (0xFFull << BTM_RECORD_STATUS_SHIFT(c))
#define BTM_RECORD_SAMPLE_BEAT(channels, c)  (2u + ((channels) + 7u) / 8u + (c) / 2u)
#define BTM_RECORD_SAMPLE_SHIFT(c)   (32u * ((c) % 2u))
#define BTM_RECORD_SAMPLE_MASK(c)    (0xFFFFFFFFull << BTM_RECORD_SAMPLE_SHIFT(c))
#define BTM_RECORD_SAMPLE_BITS       24  /* sign-extended to 32 */

/* record header */
#define BTM_RECORD_FORMAT_BEAT       0u
#define BTM_RECORD_FORMAT_SHIFT      56
#define BTM_RECORD_FORMAT_MASK       0xFF00000000000000ull
#define BTM_RECORD_FORMAT_VALUE      0x01u
#define BTM_RECORD_CHANNELS_BEAT     0u
#define BTM_RECORD_CHANNELS_SHIFT    48
#define BTM_RECORD_CHANNELS_MASK     0x00FF000000000000ull
#define BTM_RECORD_RATE_BEAT         0u
#define BTM_RECORD_RATE_SHIFT        45
#define BTM_RECORD_RATE_MASK         0x0000E00000000000ull
#define BTM_RECORD_GENERATION_BEAT   0u
#define BTM_RECORD_GENERATION        (1ull << 44)
#define BTM_RECORD_GAP_COUNT_BEAT    0u
#define BTM_RECORD_GAP_COUNT_SHIFT   16
#define BTM_RECORD_GAP_COUNT_MASK    0x00000000FFFF0000ull  /* saturates */
#define BTM_RECORD_FLAGS_BEAT        0u
#define BTM_RECORD_FLAGS_SHIFT       0
#define BTM_RECORD_FLAGS_MASK        0x000000000000FFFFull
#define BTM_RECORD_LABEL_BEAT        1u
#define BTM_RECORD_LABEL_SHIFT       32
#define BTM_RECORD_LABEL_MASK        0xFFFFFFFF00000000ull
#define BTM_RECORD_INDEX_BEAT        1u
#define BTM_RECORD_INDEX_SHIFT       0
#define BTM_RECORD_INDEX_MASK        0x00000000FFFFFFFFull

/* record flags */
#define BTM_RECORD_FLAG_GAP          (1u << 0)
#define BTM_RECORD_FLAG_SETTLING     (1u << 1)
#define BTM_RECORD_FLAG_EPOCH        (1u << 2)
#define BTM_RECORD_FLAG_LOCKED       (1u << 3)
#define BTM_RECORD_FLAG_HOLDOVER     (1u << 4)
#define BTM_RECORD_FLAG_SLEWING      (1u << 5)
#define BTM_RECORD_FLAG_STEP         (1u << 6)
#define BTM_RECORD_FLAG_INVALID      (1u << 7)

/* channel status byte */
#define BTM_CHANNEL_CLIP             (1u << 0)
#define BTM_CHANNEL_UNSTABLE         (1u << 1)
#define BTM_CHANNEL_TEST             (1u << 2)
#define BTM_CHANNEL_INVALID          (1u << 3)
#define BTM_CHANNEL_SOURCE_SHIFT     4
#define BTM_CHANNEL_SOURCE_MASK      0x00000030u
#define BTM_CHANNEL_SOURCE_A         0u
#define BTM_CHANNEL_SOURCE_B         1u
#define BTM_CHANNEL_SOURCE_AVERAGE   2u
#define BTM_CHANNEL_SOURCE_CROSSFADE 3u
#define BTM_CHANNEL_SETTLING         (1u << 6)

#endif
