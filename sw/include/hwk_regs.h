#ifndef HWK_REGS_H
#define HWK_REGS_H

#include <stdint.h>

/* byte offsets on the AXI4-Lite port; every register is a 32-bit word */

/* identification, interrupts, time base */
#define HWK_ID                    0x0000u
#define HWK_ID_VALUE              0x484B4731u
#define HWK_IRQ_STATUS            0x0010u
#define HWK_IRQ_ENABLE            0x0014u
#define HWK_SAMPLE_INDEX_LO       0x0020u
#define HWK_SAMPLE_INDEX_HI       0x0024u
#define HWK_ROUND_LO              0x0028u
#define HWK_ROUND_HI              0x002Cu

/* interrupt causes */
#define HWK_IRQ_OVERRUN           (1u << 0)
#define HWK_IRQ_SAMPLE_LOSS       (1u << 1)
#define HWK_IRQ_FIFO_OVERFLOW     (1u << 2)
#define HWK_IRQ_COMMIT_REFUSED    (1u << 3)
#define HWK_IRQ_EPOCH             (1u << 4)
#define HWK_IRQ_MEAS_DROP         (1u << 5)
#define HWK_IRQ_ACQ_DROP          (1u << 6)
#define HWK_IRQ_MEAS_DMA_ERR      (1u << 7)
#define HWK_IRQ_ACQ_DMA_ERR       (1u << 8)
#define HWK_IRQ_ACQ_DONE          (1u << 9)
#define HWK_IRQ_SLIP              (1u << 10)

/* channel staging and commit */
#define HWK_STG_MODE              0x0100u
#define HWK_STG_SPACING           0x0104u
#define HWK_STG_START_LO          0x0108u
#define HWK_STG_START_HI          0x010Cu
#define HWK_STG_CARR_RATE         0x0110u
#define HWK_STG_CARR_FRAC         0x0114u
#define HWK_STG_CARR_INT          0x0118u
#define HWK_STG_CODE_RATE         0x011Cu
#define HWK_STG_CODE_FRAC         0x0120u
#define HWK_STG_CODE_CHIP         0x0124u
#define HWK_STG_CODE_A            0x0128u
#define HWK_STG_CODE_B            0x012Cu
#define HWK_STG_CM_RESET          0x0130u
#define HWK_STG_CL_RESET          0x0134u
#define HWK_STG_COMMIT            0x0140u
#define HWK_LFSR_POLY             0x0150u
#define HWK_L1_IF_RATE            0x0154u
#define HWK_OVERRUN_LO            0x0160u
#define HWK_OVERRUN_HI            0x0164u
#define HWK_JUMP_ROW(row)         (0x0180u + 4u * (uint32_t)(row))
#define HWK_CHAN_STATUS(ch)       (0x0200u + 4u * (uint32_t)(ch))

#define HWK_MODE_OFF              0u
#define HWK_MODE_CA               1u
#define HWK_MODE_CM               2u
#define HWK_MODE_CL_SEARCH        3u
#define HWK_MODE_CL_VERIFY        4u
#define HWK_MODE_CL               5u

#define HWK_STG_MODE_VALUE(mode, prn, int_len, coef_set, aid, hold) \
  (((uint32_t)(mode) & 0x7u) | (((uint32_t)(prn) & 0x3Fu) << 8) | \
   (((uint32_t)(int_len) & 0x1Fu) << 16) | (((uint32_t)(coef_set) & 0x3u) << 24) | \
   (((uint32_t)(aid) & 0x1u) << 28) | (((uint32_t)(hold) & 0x1u) << 29))
#define HWK_STG_SPACING_VALUE(early, very_early) \
  (((uint32_t)(early) & 0xFFFu) | (((uint32_t)(very_early) & 0xFFFu) << 16))
#define HWK_STG_CODE_CHIP_VALUE(chip, period) \
  (((uint32_t)(chip) & 0x7FFFu) | (((uint32_t)(period) & 0x7Fu) << 16))

#define HWK_CHAN_STATUS_MODE(v)      ((v) & 0x7u)
#define HWK_CHAN_STATUS_HALTED       (1u << 3)
#define HWK_CHAN_STATUS_PENDING      (1u << 4)
#define HWK_CHAN_STATUS_GEN(v)       (((v) >> 8) & 0xFFu)

#define HWK_LFSR_POLY_GPS         0445112474u

/* sample port */
#define HWK_SP_STATUS             0x0400u
#define HWK_SP_STATUS_OVERFLOW    (1u << 0)
#define HWK_SP_STATUS_SAMPLE_LOSS (1u << 1)
#define HWK_HIST_WINDOW           0x0404u
#define HWK_HIST_CTRL             0x0408u
#define HWK_HIST_SEQ              0x040Cu
#define HWK_HIST_BIN(band, comp, code) \
  (0x0500u + 4u * (32u * (uint32_t)(band) + 16u * (uint32_t)(comp) + (uint32_t)((code) + 8)))

/* measurement */
#define HWK_EPOCH_PERIOD          0x0600u
#define HWK_EPOCH_START_LO        0x0604u
#define HWK_EPOCH_START_HI        0x0608u
#define HWK_EPOCH_CTRL            0x060Cu
#define HWK_EPOCH_COUNT           0x0610u
#define HWK_VIEW_SEQ              0x0614u
#define HWK_RECORD_VIEW(ch, word) (0x2000u + 64u * (uint32_t)(ch) + 4u * (uint32_t)(word))

/* dma writer; HWK_RING_MEAS or HWK_RING_ACQ selects the ring */
#define HWK_RING_MEAS             0x0700u
#define HWK_RING_ACQ              0x0720u
#define HWK_RING_BASE_LO(ring)    ((ring) + 0x00u)
#define HWK_RING_BASE_HI(ring)    ((ring) + 0x04u)
#define HWK_RING_SIZE(ring)       ((ring) + 0x08u)
#define HWK_RING_WR(ring)         ((ring) + 0x0Cu)
#define HWK_RING_RD(ring)         ((ring) + 0x10u)
#define HWK_RING_DROPS(ring)      ((ring) + 0x14u)
#define HWK_RING_CTRL(ring)       ((ring) + 0x18u)
#define HWK_RING_CTRL_ENABLE      (1u << 0)
#define HWK_RING_CTRL_STOPPED     (1u << 1)
#define HWK_RING_CTRL_CLEAR_DROPS (1u << 2)

/* tracking loops */
#define HWK_COEF_C1(set)          (0x0800u + 0x20u * (uint32_t)(set))
#define HWK_COEF_C2(set)          (0x0804u + 0x20u * (uint32_t)(set))
#define HWK_COEF_C3(set)          (0x0808u + 0x20u * (uint32_t)(set))
#define HWK_COEF_F2(set)          (0x080Cu + 0x20u * (uint32_t)(set))
#define HWK_COEF_F3(set)          (0x0810u + 0x20u * (uint32_t)(set))
#define HWK_COEF_D1(set)          (0x0814u + 0x20u * (uint32_t)(set))
#define HWK_COEF_D2(set)          (0x0818u + 0x20u * (uint32_t)(set))
#define HWK_COEF_VALUE(gain, shift) (((uint32_t)(uint16_t)(gain)) | (((uint32_t)(shift) & 0x1Fu) << 16))
#define HWK_L2_IF_RATE            0x0900u

/* lock and sync */
#define HWK_LOCK_IQ_SHIFT         0x0A00u
#define HWK_LOCK_PLI              0x0A04u
#define HWK_LOCK_PLL_COUNT        0x0A08u
#define HWK_LOCK_CN0_WIN          0x0A0Cu
#define HWK_LOCK_CODE_THR         0x0A10u
#define HWK_LOCK_SLIP_THR         0x0A14u
#define HWK_LOCK_BS_MIN           0x0A18u
#define HWK_LOCK_BS_CTRL          0x0A1Cu
#define HWK_HO_CTRL               0x0A20u
#define HWK_HO_CTRL_ENABLE        (1u << 0)
#define HWK_HO_CTRL_VERIFY(n)     (((uint32_t)(n) & 0xFu) << 8)
#define HWK_HO_THR                0x0A24u
#define HWK_HO_THR_VALUE(cm_shift, runner_shift) \
  (((uint32_t)(cm_shift) & 0xFu) | (((uint32_t)(runner_shift) & 0xFu) << 8))
#define HWK_LOCK_CODE_COUNT       0x0A28u
#define HWK_LOCK_IQ_EXTRA         0x0A2Cu
#define HWK_LOCK_IQ_EXTRA_VALUE(l2_shift, sync_shift) \
  (((uint32_t)(l2_shift) & 0xFu) | (((uint32_t)(sync_shift) & 0xFu) << 8))
#define HWK_HO_STATUS(ch)         (0x0A80u + 4u * ((uint32_t)(ch) - 20u))
#define HWK_HO_STATE(v)           ((uint32_t)(v) & 0x7u)
#define HWK_HO_PASS(v)            (((uint32_t)(v) >> 3) & 0x1u)
#define HWK_HO_HYPOTHESIS(v)      (((uint32_t)(v) >> 8) & 0x7Fu)
#define HWK_HO_IDLE               0u
#define HWK_HO_SEARCH             1u
#define HWK_HO_VERIFY             2u
#define HWK_HO_TAKEOVER           3u
#define HWK_HO_TRACK              4u
#define HWK_HO_FAILED             5u

/* snapshot decimator */
#define HWK_SNAP_START_LO         0x1000u
#define HWK_SNAP_START_HI         0x1004u
#define HWK_SNAP_START_HI_VALUE(block_hi, l1, l2) \
  (((uint32_t)(block_hi) & 0xFFFFFFu) | (((uint32_t)(l1) & 1u) << 24) | (((uint32_t)(l2) & 1u) << 25))
#define HWK_SNAP_SHIFT            0x1008u
#define HWK_SNAP_SHIFT_VALUE(l1, l2) (((uint32_t)(l1) & 0xFu) | (((uint32_t)(l2) & 0xFu) << 8))
#define HWK_SNAP_RELEASE          0x100Cu
#define HWK_SNAP_L1_IF_RATE       0x1010u
#define HWK_SNAP_L2_IF_RATE       0x1014u
#define HWK_SNAP_STATUS           0x1018u
#define HWK_SNAP_STATUS_VALID(band)     (1u << (4u * (uint32_t)(band)))
#define HWK_SNAP_STATUS_CAPTURING(band) (2u << (4u * (uint32_t)(band)))
#define HWK_SNAP_STATUS_INVALID(band)   (4u << (4u * (uint32_t)(band)))
#define HWK_SNAP_STATUS_CAPTURE_REFUSED (1u << 8)
#define HWK_SNAP_STATUS_RELEASE_REFUSED (1u << 9)
#define HWK_SNAP_L1_START_LO      0x1020u
#define HWK_SNAP_L1_START_HI      0x1024u
#define HWK_SNAP_L2_START_LO      0x1028u
#define HWK_SNAP_L2_START_HI      0x102Cu
#define HWK_SNAP_WORDS            10240u

/* acquisition controller */
#define HWK_ACQ_START             0x1100u
#define HWK_ACQ_MODE              0x1104u
#define HWK_ACQ_MODE_VALUE(band, cm) (((uint32_t)(band) & 1u) | (((uint32_t)(cm) & 1u) << 1))
#define HWK_ACQ_PRNS              0x1108u
#define HWK_ACQ_PRN_BIT(prn)      (1u << ((uint32_t)(prn) - 1u))
#define HWK_ACQ_CENTRE            0x110Cu
#define HWK_ACQ_STEP              0x1110u
#define HWK_ACQ_BINS              0x1114u
#define HWK_ACQ_LENGTH            0x1118u
#define HWK_ACQ_SCHED             0x111Cu
#define HWK_ACQ_SCHED_VALUE(fwd, inv) (((uint32_t)(fwd) & 0x7FFu) | (((uint32_t)(inv) & 0x7FFu) << 16))
#define HWK_ACQ_SHIFT             0x1120u
#define HWK_ACQ_STATUS            0x1124u
#define HWK_ACQ_STATUS_BUSY       (1u << 0)
#define HWK_ACQ_STATUS_PRN(v)     (((uint32_t)(v) >> 8) & 0x3Fu)
#define HWK_ACQ_COUNT             0x1128u
#define HWK_ACQ_CYCLES            0x112Cu
#define HWK_ACQ_LATCH_HELD        0x1130u
#define HWK_ACQ_CM_WINDOW         0x1134u
#define HWK_ACQ_CM_WINDOW_VALUE(chip, width_log2) (((uint32_t)(chip) & 0x3FFFu) | (((uint32_t)(width_log2) & 0xFu) << 16))
#define HWK_ACQ_CM_SOURCE         0x1138u
#define HWK_ACQ_CM_SOURCE_VALUE(from_l1, chan) (((uint32_t)(from_l1) & 1u) | (((uint32_t)(chan) & 0x1Fu) << 8))
#define HWK_ACQ_CM_STATE          0x113Cu
#define HWK_ACQ_RESULT(word)      (0x1140u + 4u * (uint32_t)(word))
#define HWK_ACQ_LATCH(ch, word)   (0x1200u + 64u * (uint32_t)(ch) + 4u * (uint32_t)(word))
#define HWK_ACQ_RATE_PER_HZ       2097.152

/* measurement record, eight little-endian 64-bit words */
struct hwk_record {
  uint64_t sample;
  uint64_t carrier;
  uint64_t code;
  uint64_t rates;
  uint64_t prompt;
  uint64_t aiding;
  uint64_t status;
  uint64_t epoch;
};

#define HWK_RECORD_CARR_FRAC(r)    ((uint32_t)(r)->carrier)
#define HWK_RECORD_CARR_INT(r)     ((uint32_t)((r)->carrier >> 32))
#define HWK_RECORD_CODE_FRAC(r)    ((uint32_t)(r)->code)
#define HWK_RECORD_CODE_CHIP(r)    ((uint32_t)((r)->code >> 32) & 0x7FFFu)
#define HWK_RECORD_CODE_PERIOD(r)  ((uint32_t)((r)->code >> 48) & 0x7Fu)
#define HWK_RECORD_AID_REM(r)      ((uint32_t)((r)->code >> 56) & 0x7Fu)
#define HWK_RECORD_CARR_RATE(r)    ((int32_t)(uint32_t)(r)->rates)
#define HWK_RECORD_CODE_RATE(r)    ((uint32_t)((r)->rates >> 32))
#define HWK_RECORD_PROMPT_I(r)     ((int32_t)(uint32_t)(r)->prompt)
#define HWK_RECORD_PROMPT_Q(r)     ((int32_t)(uint32_t)((r)->prompt >> 32))
#define HWK_RECORD_AID_Q(r)        ((int32_t)(uint32_t)(r)->aiding)
#define HWK_RECORD_AID_R(r)        ((uint32_t)((r)->aiding >> 32) & 0x7Fu)
#define HWK_RECORD_AID_EN(r)       ((uint32_t)((r)->aiding >> 39) & 0x1u)
#define HWK_RECORD_INT_LEN(r)      ((uint32_t)((r)->aiding >> 40) & 0x1Fu)
#define HWK_RECORD_CN0(r)          ((uint32_t)((r)->aiding >> 48) & 0xFFFFu)
#define HWK_RECORD_CHANNEL(r)      ((uint32_t)(r)->status & 0x3Fu)
#define HWK_RECORD_MODE(r)         ((uint32_t)((r)->status >> 8) & 0x7u)
#define HWK_RECORD_GEN(r)          ((uint32_t)((r)->status >> 16) & 0xFFu)
#define HWK_RECORD_HO_STATE(r)     ((uint32_t)((r)->status >> 36) & 0x7u)
#define HWK_RECORD_HO_PASS(r)      ((uint32_t)((r)->status >> 39) & 0x1u)
#define HWK_RECORD_HO_HYP(r)       ((uint32_t)((r)->status >> 40) & 0x7Fu)
#define HWK_RECORD_VALID           (1ull << 24)
#define HWK_RECORD_PHASE_LOCK      (1ull << 25)
#define HWK_RECORD_CODE_LOCK       (1ull << 26)
#define HWK_RECORD_BIT_SYNC        (1ull << 27)
#define HWK_RECORD_SLIP            (1ull << 28)
#define HWK_RECORD_OVERRUN         (1ull << 29)
#define HWK_RECORD_SAMPLE_LOSS     (1ull << 30)
#define HWK_RECORD_LOCK_STATE(r)   ((uint32_t)((r)->status >> 32) & 0x3u)
#define HWK_RECORD_EPOCH(r)        ((uint32_t)(r)->epoch)

/* acquisition record, eight little-endian 64-bit words */
struct hwk_acq_record {
  uint64_t header;
  uint64_t snap_start;
  uint64_t peaks;
  uint64_t position;
  uint64_t scale;
  uint64_t request;
  uint64_t cm_window;
  uint64_t cm_centre;
};

#define HWK_ACQ_REC_SEARCH(r)      ((uint32_t)(r)->header)
#define HWK_ACQ_REC_PRN(r)         ((uint32_t)((r)->header >> 32) & 0x3Fu)
#define HWK_ACQ_REC_BAND(r)        ((uint32_t)((r)->header >> 40) & 0x1u)
#define HWK_ACQ_REC_CODE(r)        ((uint32_t)((r)->header >> 41) & 0x1u)
#define HWK_ACQ_REC_STATUS(r)      ((uint32_t)((r)->header >> 48) & 0xFu)
#define HWK_ACQ_REC_ACC_SAT        (1ull << 56)
#define HWK_ACQ_REC_PROD_SAT       (1ull << 57)
#define HWK_ACQ_REC_FFT_SAT        (1ull << 58)
#define HWK_ACQ_REC_PEAK(r)        ((uint32_t)(r)->peaks)
#define HWK_ACQ_REC_SECOND(r)      ((uint32_t)((r)->peaks >> 32))
#define HWK_ACQ_REC_NOISE(r)       ((uint32_t)(r)->position)
#define HWK_ACQ_REC_LAG(r)         ((uint32_t)((r)->position >> 32) & 0x7FFu)
#define HWK_ACQ_REC_BIN(r)         ((uint32_t)((r)->position >> 48) & 0x3Fu)
#define HWK_ACQ_REC_RATE(r)        ((int32_t)(uint32_t)(r)->scale)
#define HWK_ACQ_REC_REFERENCE(r)   ((int32_t)((int8_t)((uint8_t)(((r)->scale >> 32) & 0x7Fu) << 1) >> 1))
#define HWK_ACQ_REC_SHIFT(r)       ((uint32_t)((r)->scale >> 40) & 0x1Fu)
#define HWK_ACQ_REC_BINS(r)        ((uint32_t)(r)->request & 0x3Fu)
#define HWK_ACQ_REC_LENGTH(r)      ((uint32_t)((r)->request >> 8) & 0x1Fu)

/* record status; 1 to 3 are cm searches whose l1 channel could not place the window */
#define HWK_ACQ_REC_SEARCHED       0u
#define HWK_ACQ_REC_NO_LATCH       1u
#define HWK_ACQ_REC_NO_LOCK        2u
#define HWK_ACQ_REC_NO_BIT_SYNC    3u

/* cm records only */
#define HWK_ACQ_REC_CM_POSITION(r) ((uint32_t)(r)->cm_window & 0xFFFFu)
#define HWK_ACQ_REC_CM_CHIP(r)     ((uint32_t)((r)->cm_window >> 16) & 0x3FFFu)
#define HWK_ACQ_REC_CM_START(r)    ((uint32_t)((r)->cm_window >> 32) & 0xFFFFu)
#define HWK_ACQ_REC_CM_WIDTH_LOG2(r) ((uint32_t)((r)->cm_window >> 48) & 0xFu)
#define HWK_ACQ_REC_CM_FROM_L1(r)  ((uint32_t)((r)->cm_window >> 52) & 0x1u)
#define HWK_ACQ_REC_CM_CHAN(r)     ((uint32_t)((r)->cm_window >> 56) & 0x1Fu)
#define HWK_ACQ_REC_CM_CENTRE(r)   ((int32_t)(uint32_t)(r)->cm_centre)

#endif
