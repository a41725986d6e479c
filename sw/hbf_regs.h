#ifndef HBF_REGS_H
#define HBF_REGS_H

#include <stdint.h>

/* identification */
#define HBF_ID_VALUE               0x48424600u
#define HBF_VERSION_VALUE          0x00010000u

/* register offsets from the block base */
#define HBF_ID                     0x0000u
#define HBF_VERSION                0x0004u
#define HBF_CONFIG                 0x0008u
#define HBF_CTRL                   0x0010u
#define HBF_STATUS                 0x0014u
#define HBF_IRQ_MASK               0x0018u
#define HBF_PATTERN                0x0020u
#define HBF_TIMING                 0x0024u
#define HBF_FB_BASE_LO             0x0030u
#define HBF_FB_BASE_HI             0x0034u
#define HBF_FB_SLOT_STRIDE         0x0038u
#define HBF_FB_LINE_STRIDE         0x003Cu
#define HBF_FB_SLOTS               0x0040u
#define HBF_DESC_BASE_LO           0x0044u
#define HBF_DESC_BASE_HI           0x0048u
#define HBF_DESC_READ_INDEX        0x004Cu
#define HBF_DESC_WRITE_INDEX       0x0050u
#define HBF_SEQ_LEN                0x0060u
#define HBF_SEQ_STATUS             0x0064u
#define HBF_SWAP_STATUS            0x0070u
#define HBF_SWAP_TRIGGER           0x0074u
#define HBF_CHECK_SPAN             0x0078u
#define HBF_TRIGGER_COUNT          0x0080u
#define HBF_SKIP_COUNT             0x0084u
#define HBF_DROP_COUNT             0x0088u
#define HBF_FRAME_COUNT            0x008Cu
#define HBF_CTX_STATE              0x0090u
#define HBF_ENGINE_STATE           0x0094u
#define HBF_HOLD_DELAY             0x00D0u
#define HBF_FIGURE_INDEX           0x00D4u
#define HBF_FIGURE_ENGINE          0x00D8u
#define HBF_FIGURE_HEADROOM        0x00DCu
#define HBF_FIGURE_TERMS           0x00E0u
#define HBF_FIGURE_REACH           0x00E4u
#define HBF_CHAN_MASK(n)           (0x00A0u + 4u * (uint32_t)(n))
#define HBF_PATTERN_CHAN(n)        (0x00B0u + 4u * (uint32_t)(n))
#define HBF_CHAN_WORDS             4u

/* CONFIG */
#define HBF_CONFIG_GROUPS_SHIFT    0
#define HBF_CONFIG_GROUPS_MASK     0x000000FFu
#define HBF_CONFIG_ENGINES_SHIFT   8
#define HBF_CONFIG_ENGINES_MASK    0x0000FF00u
#define HBF_CONFIG_SLOTS_SHIFT     16
#define HBF_CONFIG_SLOTS_MASK      0x00FF0000u
#define HBF_CONFIG_CONTEXTS_SHIFT  24
#define HBF_CONFIG_CONTEXTS_MASK   0xFF000000u

/* CTRL */
#define HBF_CTRL_ENABLE            0x00000001u
#define HBF_CTRL_SWAP              0x00000002u

/* STATUS and IRQ_MASK */
#define HBF_ST_PATTERN_ERROR       0x00000001u
#define HBF_ST_PORT_LOST           0x00000002u
#define HBF_ST_REALIGNED           0x00000004u
#define HBF_ST_SKIPPED             0x00000008u
#define HBF_ST_SWAP_REFUSED        0x00000010u
#define HBF_ST_SWAP_DONE           0x00000020u
#define HBF_ST_FRAME_WRITTEN       0x00000040u
#define HBF_ST_FRAME_DROPPED       0x00000080u
#define HBF_ST_READ_ERROR          0x00000100u
#define HBF_ST_WRITE_ERROR         0x00000200u
#define HBF_ST_PORT_MISSING        0x00000400u
#define HBF_ST_ALL                 0x000007FFu

/* PATTERN */
#define HBF_PATTERN_MODE_SHIFT     0
#define HBF_PATTERN_MODE_MASK      0x00000003u
#define HBF_PATTERN_WORD_SHIFT     16
#define HBF_PATTERN_WORD_MASK      0x3FFF0000u
#define HBF_PATTERN_OFF            0u
#define HBF_PATTERN_RAMP           1u
#define HBF_PATTERN_TOGGLE         2u
#define HBF_PATTERN_FIXED          3u

/* TIMING */
#define HBF_TIMING_GATHER_SHIFT    0
#define HBF_TIMING_GATHER_MASK     0x000000FFu
#define HBF_TIMING_LOSS_SHIFT      8
#define HBF_TIMING_LOSS_MASK       0x0000FF00u
#define HBF_TIMING_RESET           0x00003010u

/* frame buffer and descriptor ring */
#define HBF_ADDR_HI_MASK           0x000000FFu
#define HBF_FB_LINE_STRIDE_MASK    0x00FFFFFFu
#define HBF_FB_SLOTS_MASK          0x0000003Fu
#define HBF_DESC_INDEX_MASK        0x0000003Fu

/* SEQ_LEN and SEQ_STATUS */
#define HBF_SEQ_LEN_MASK           0x0000007Fu
#define HBF_SEQ_MAX                64u
#define HBF_SEQ_ST_LEN_SHIFT       0
#define HBF_SEQ_ST_LEN_MASK        0x0000007Fu
#define HBF_SEQ_ST_PTR_SHIFT       8
#define HBF_SEQ_ST_PTR_MASK        0x00003F00u
#define HBF_SEQ_ST_VALID           0x00010000u
#define HBF_SEQ_ST_BANK            0x00020000u
#define HBF_SEQ_ST_STAGED          0x00040000u

/* SWAP_STATUS */
#define HBF_SWAP_ST_CHECKING       0x00000001u
#define HBF_SWAP_ST_PENDING        0x00000002u
#define HBF_SWAP_ST_RESULT_SHIFT   4
#define HBF_SWAP_ST_RESULT_MASK    0x00000030u
#define HBF_SWAP_ST_INDEX_SHIFT    8
#define HBF_SWAP_ST_INDEX_MASK     0x00003F00u
#define HBF_SWAP_ST_REASON_SHIFT   16
#define HBF_SWAP_ST_REASON_MASK    0x000F0000u

/* CHECK_SPAN */
#define HBF_CHECK_SPAN_SPAN_SHIFT  0
#define HBF_CHECK_SPAN_SPAN_MASK   0x0000FFFFu
#define HBF_CHECK_SPAN_ENTRY_SHIFT 16
#define HBF_CHECK_SPAN_ENTRY_MASK  0x003F0000u
#define HBF_SPAN_LIMIT             2048u

#define HBF_SWAP_RESULT_NONE       0u
#define HBF_SWAP_RESULT_ACCEPTED   1u
#define HBF_SWAP_RESULT_REFUSED    2u

/* checker reasons, in order of precedence */
#define HBF_REASON_NONE            0u
#define HBF_REASON_SEQ_LEN         1u
#define HBF_REASON_LINES           2u
#define HBF_REASON_RATE            3u
#define HBF_REASON_SAMPLES         4u
#define HBF_REASON_FS              5u
#define HBF_REASON_FNUM            6u
#define HBF_REASON_DECIM           7u
#define HBF_REASON_TAPS            8u
#define HBF_REASON_TX_MODE         9u
#define HBF_REASON_SPAN            10u
#define HBF_REASON_LAG             11u

/* checker limits */
#define HBF_RATE_LIMIT_KHZ         40984u
#define HBF_SAMPLES_MIN            1u
#define HBF_SAMPLES_MAX            16384u
#define HBF_FS_KHZ_MIN             10000u
#define HBF_FS_KHZ_MAX             40000u
#define HBF_FNUM_MIN               16u
#define HBF_FNUM_MAX               128u
#define HBF_DECIM_MIN              1u
#define HBF_DECIM_MAX              16u
#define HBF_TAPS_MIN               1u
#define HBF_TAPS_MAX               64u

/* trigger spacing: sample periods added to the engine time for the event change */
#define HBF_EVENT_CHANGE_PERIODS   16u

/* trigger hold-off: figures in core cycles */
#define HBF_CORE_KHZ               333333u
#define HBF_FIGURE_MAX             0x00FFFFFFu
#define HBF_HOLD_DELAY_MASK        0x00FFFFFFu
#define HBF_FIGURE_INDEX_ENTRY_SHIFT 0
#define HBF_FIGURE_INDEX_ENTRY_MASK  0x0000003Fu
#define HBF_FIGURE_INDEX_SHADOW    0x00000100u
#define HBF_FIGURE_PREP_SHIFT      0
#define HBF_FIGURE_PREP_MASK       0x00000FFFu
#define HBF_FIGURE_CHANGE_SHIFT    16
#define HBF_FIGURE_CHANGE_MASK     0x03FF0000u
#define HBF_FIGURE_LOAD_CYCLES     5u
#define HBF_REACH_NONE             0x0001FFFFu
#define HBF_FIGURE_REACH_MASK      0x0001FFFFu
#define HBF_HOLD_ALLOC_CYCLES      18u
#define HBF_HOLD_SKIP_PREP_CYCLES  35u

/* CTX_STATE: four bits per context, then the sequencer pointers */
#define HBF_CTX_ST_ALLOCATED(c)    (0x1u << (4u * (c)))
#define HBF_CTX_ST_TRIGGERED(c)    (0x2u << (4u * (c)))
#define HBF_CTX_ST_SKIPPED(c)      (0x4u << (4u * (c)))
#define HBF_CTX_ST_INVALID(c)      (0x8u << (4u * (c)))
#define HBF_CTX_ST_NEXT_SHIFT      16
#define HBF_CTX_ST_NEXT_MASK       0x00030000u
#define HBF_CTX_ST_NEWEST_SHIFT    18
#define HBF_CTX_ST_NEWEST_MASK     0x000C0000u
#define HBF_CTX_ST_NEWEST_VALID    0x00100000u
#define HBF_CTX_ST_WAITING         0x00200000u
#define HBF_CTX_ST_PENDING         0x00400000u
#define HBF_CTX_ST_PREP_SHIFT      24
#define HBF_CTX_ST_PREP_MASK       0x03000000u
#define HBF_CTX_ST_PREP_VALID      0x04000000u

/* ENGINE_STATE: four bits per engine */
#define HBF_ENG_ST_CTX_SHIFT(e)    (4u * (e))
#define HBF_ENG_ST_CTX_MASK(e)     (0x3u << (4u * (e)))
#define HBF_ENG_ST_STARTED(e)      (0x4u << (4u * (e)))
#define HBF_ENG_ST_BUSY(e)         (0x8u << (4u * (e)))

/* table windows: word index = (offset - base) / 4 */
#define HBF_TBL_INTERP_BASE        0x1000u
#define HBF_TBL_INTERP_SETS        2u
#define HBF_TBL_INTERP_SET_WORDS   136u
#define HBF_TBL_INTERP_SET_STRIDE  256u
#define HBF_TBL_WINDOW_BASE        0x2000u
#define HBF_TBL_WINDOW_WORDS       256u
#define HBF_TBL_OFFSET_BASE        0x3000u
#define HBF_TBL_OFFSET_WORDS       128u
#define HBF_TBL_PROBE_BASE         0x4000u
#define HBF_TBL_PROBE_WORDS        16u
#define HBF_TBL_IQ_BASE            0x5000u
#define HBF_TBL_IQ_WORDS           256u
#define HBF_TBL_ELEMENT_BASE       0x6000u
#define HBF_TBL_ELEMENT_WORDS      2048u

#define HBF_TBL_INTERP(set, row, tap)     (HBF_TBL_INTERP_BASE + 4u * (HBF_TBL_INTERP_SET_STRIDE * (uint32_t)(set) + 8u * (uint32_t)(row) + (uint32_t)(tap)))
#define HBF_TBL_WINDOW(i)                 (HBF_TBL_WINDOW_BASE + 4u * (uint32_t)(i))
#define HBF_TBL_OFFSET(ch)                (HBF_TBL_OFFSET_BASE + 4u * (uint32_t)(ch))
#define HBF_TBL_PROBE(probe, field)       (HBF_TBL_PROBE_BASE + 4u * (4u * (uint32_t)(probe) + (uint32_t)(field)))
#define HBF_TBL_IQ(set, tap)              (HBF_TBL_IQ_BASE + 4u * (64u * (uint32_t)(set) + (uint32_t)(tap)))
#define HBF_TBL_ELEMENT(probe, el, field) (HBF_TBL_ELEMENT_BASE + 4u * (512u * (uint32_t)(probe) + 4u * (uint32_t)(el) + (uint32_t)(field)))

#define HBF_PROBE_KIND             0u
#define HBF_PROBE_ELEMENTS         1u
#define HBF_PROBE_PITCH            2u
#define HBF_PROBE_RADIUS           3u

#define HBF_ELEMENT_X              0u
#define HBF_ELEMENT_Z              1u
#define HBF_ELEMENT_NORMAL_X       2u
#define HBF_ELEMENT_NORMAL_Z       3u

#define HBF_KIND_LINEAR            0u
#define HBF_KIND_CONVEX            1u
#define HBF_KIND_PHASED            2u

#define HBF_TX_FOCUSED             0u
#define HBF_TX_PLANE               1u
#define HBF_TX_DIVERGING           2u

/* event table (shadow copy) */
#define HBF_EVT_BASE               0x8000u
#define HBF_EVT_ENTRIES            64u
#define HBF_EVT_WORDS              16u
#define HBF_EVT_WORD(entry, word)  (HBF_EVT_BASE + 4u * (HBF_EVT_WORDS * (uint32_t)(entry) + (uint32_t)(word)))

/* event entry word 0 */
#define HBF_EV0_LINES_SHIFT        0
#define HBF_EV0_LINES_MASK         0x0000003Fu
#define HBF_EV0_PROBE_SHIFT        8
#define HBF_EV0_PROBE_MASK         0x00000300u
#define HBF_EV0_TX_MODE_SHIFT      12
#define HBF_EV0_TX_MODE_MASK       0x00003000u
#define HBF_EV0_FRAME_FIRST        0x00010000u
#define HBF_EV0_FRAME_LAST         0x00020000u
#define HBF_EV0_OUT_IQ             0x00040000u
#define HBF_EV0_LOSS_SHIFT         24
#define HBF_EV0_LOSS_MASK          0xFF000000u

/* event entry word 1 */
#define HBF_EV1_SAMPLES_SHIFT      0
#define HBF_EV1_SAMPLES_MASK       0x00007FFFu
#define HBF_EV1_FS_KHZ_SHIFT       16
#define HBF_EV1_FS_KHZ_MASK        0xFFFF0000u

/* event entry word 2 */
#define HBF_EV2_FNUM_SHIFT         0
#define HBF_EV2_FNUM_MASK          0x000000FFu
#define HBF_EV2_DECIM_SHIFT        8
#define HBF_EV2_DECIM_MASK         0x00001F00u
#define HBF_EV2_TAPS_SHIFT         16
#define HBF_EV2_TAPS_MASK          0x007F0000u
#define HBF_EV2_IQ_SET_SHIFT       24
#define HBF_EV2_IQ_SET_MASK        0x03000000u
#define HBF_EV2_INTERP_SET_SHIFT   26
#define HBF_EV2_INTERP_SET_MASK    0x04000000u

/* event entry word 3 */
#define HBF_EV3_SOUND_SHIFT        0
#define HBF_EV3_SOUND_MASK         0x00000FFFu
#define HBF_EV3_DIR_COS_SHIFT      16
#define HBF_EV3_DIR_COS_MASK       0xFFFF0000u

/* event entry words 4, 5 and 9: two signed 16-bit fields each */
#define HBF_EV_LO16_SHIFT          0
#define HBF_EV_LO16_MASK           0x0000FFFFu
#define HBF_EV_HI16_SHIFT          16
#define HBF_EV_HI16_MASK           0xFFFF0000u

/* event entry words 6, 7 and 8: one signed 24-bit position */
#define HBF_EV_POS_MASK            0x00FFFFFFu

/* event entry word 11 */
#define HBF_EV11_RF_SHIFT_SHIFT    0
#define HBF_EV11_RF_SHIFT_MASK     0x0000001Fu
#define HBF_EV11_IQ_SHIFT_SHIFT    8
#define HBF_EV11_IQ_SHIFT_MASK     0x00001F00u

/* event entry word 12 */
#define HBF_EV12_ANGLE_SHIFT       0
#define HBF_EV12_ANGLE_MASK        0x0000001Fu
#define HBF_EV12_ANGLES_SHIFT      8
#define HBF_EV12_ANGLES_MASK       0x00003F00u
#define HBF_EV12_LINE_BASE_SHIFT   16
#define HBF_EV12_LINE_BASE_MASK    0x03FF0000u

/* word index of each event field */
#define HBF_EVW_FLAGS              0u
#define HBF_EVW_SAMPLES_FS         1u
#define HBF_EVW_FNUM_IQ            2u
#define HBF_EVW_SOUND_DIR          3u
#define HBF_EVW_LINE_POS           4u
#define HBF_EVW_STEER              5u
#define HBF_EVW_TX_ORIGIN_X        6u
#define HBF_EVW_TX_SOURCE_X        7u
#define HBF_EVW_TX_SOURCE_Z        8u
#define HBF_EVW_TX_ANGLE_OFFSET    9u
#define HBF_EVW_NCO_STEP           10u
#define HBF_EVW_SHIFTS             11u
#define HBF_EVW_COMPOUND           12u

/* one event in software form */
typedef struct {
  uint32_t probe;
  uint32_t tx_mode;
  uint32_t lines;
  uint32_t samples;
  uint32_t fs_khz;
  uint32_t sound_mps;
  int32_t line_pos0;
  int32_t line_pos_step;
  int32_t steer0;
  int32_t steer_step;
  int32_t tx_origin_x;
  int32_t tx_source_x;
  int32_t tx_source_z;
  int32_t tx_angle;
  int32_t delay_offset;
  uint32_t fnum;
  uint32_t dir_cos;
  uint32_t out_iq;
  uint32_t rf_shift;
  uint32_t decim;
  uint32_t iq_taps;
  uint32_t iq_set;
  uint32_t interp_set;
  uint32_t nco_step;
  uint32_t iq_shift;
  uint32_t angle;
  uint32_t angles;
  uint32_t line_base;
  uint32_t frame_first;
  uint32_t frame_last;
  uint32_t loss_cycles;
} hbf_event_t;

static inline uint32_t hbf_field(uint32_t value, unsigned shift, uint32_t mask)
{
  return (value << shift) & mask;
}

static inline uint32_t hbf_get(uint32_t word, unsigned shift, uint32_t mask)
{
  return (word & mask) >> shift;
}

static inline int32_t hbf_sext(uint32_t value, unsigned bits)
{
  uint32_t sign = 1u << (bits - 1u);
  value &= (sign << 1) - 1u;
  return (int32_t)(value ^ sign) - (int32_t)sign;
}

/* pack an event into its 16 table words; words 13 to 15 are zero */
static inline void hbf_event_pack(const hbf_event_t *ev, uint32_t words[HBF_EVT_WORDS])
{
  unsigned i;

  for (i = 0; i < HBF_EVT_WORDS; i++) {
    words[i] = 0u;
  }

  words[0] = hbf_field(ev->lines, HBF_EV0_LINES_SHIFT, HBF_EV0_LINES_MASK) |
             hbf_field(ev->probe, HBF_EV0_PROBE_SHIFT, HBF_EV0_PROBE_MASK) |
             hbf_field(ev->tx_mode, HBF_EV0_TX_MODE_SHIFT, HBF_EV0_TX_MODE_MASK) |
             (ev->frame_first ? HBF_EV0_FRAME_FIRST : 0u) |
             (ev->frame_last ? HBF_EV0_FRAME_LAST : 0u) |
             (ev->out_iq ? HBF_EV0_OUT_IQ : 0u) |
             hbf_field(ev->loss_cycles, HBF_EV0_LOSS_SHIFT, HBF_EV0_LOSS_MASK);
  words[1] = hbf_field(ev->samples, HBF_EV1_SAMPLES_SHIFT, HBF_EV1_SAMPLES_MASK) |
             hbf_field(ev->fs_khz, HBF_EV1_FS_KHZ_SHIFT, HBF_EV1_FS_KHZ_MASK);
  words[2] = hbf_field(ev->fnum, HBF_EV2_FNUM_SHIFT, HBF_EV2_FNUM_MASK) |
             hbf_field(ev->decim, HBF_EV2_DECIM_SHIFT, HBF_EV2_DECIM_MASK) |
             hbf_field(ev->iq_taps, HBF_EV2_TAPS_SHIFT, HBF_EV2_TAPS_MASK) |
             hbf_field(ev->iq_set, HBF_EV2_IQ_SET_SHIFT, HBF_EV2_IQ_SET_MASK) |
             hbf_field(ev->interp_set, HBF_EV2_INTERP_SET_SHIFT, HBF_EV2_INTERP_SET_MASK);
  words[3] = hbf_field(ev->sound_mps, HBF_EV3_SOUND_SHIFT, HBF_EV3_SOUND_MASK) |
             hbf_field(ev->dir_cos, HBF_EV3_DIR_COS_SHIFT, HBF_EV3_DIR_COS_MASK);
  words[4] = hbf_field((uint32_t)ev->line_pos0, HBF_EV_LO16_SHIFT, HBF_EV_LO16_MASK) |
             hbf_field((uint32_t)ev->line_pos_step, HBF_EV_HI16_SHIFT, HBF_EV_HI16_MASK);
  words[5] = hbf_field((uint32_t)ev->steer0, HBF_EV_LO16_SHIFT, HBF_EV_LO16_MASK) |
             hbf_field((uint32_t)ev->steer_step, HBF_EV_HI16_SHIFT, HBF_EV_HI16_MASK);
  words[6] = (uint32_t)ev->tx_origin_x & HBF_EV_POS_MASK;
  words[7] = (uint32_t)ev->tx_source_x & HBF_EV_POS_MASK;
  words[8] = (uint32_t)ev->tx_source_z & HBF_EV_POS_MASK;
  words[9] = hbf_field((uint32_t)ev->tx_angle, HBF_EV_LO16_SHIFT, HBF_EV_LO16_MASK) |
             hbf_field((uint32_t)ev->delay_offset, HBF_EV_HI16_SHIFT, HBF_EV_HI16_MASK);
  words[10] = ev->nco_step;
  words[11] = hbf_field(ev->rf_shift, HBF_EV11_RF_SHIFT_SHIFT, HBF_EV11_RF_SHIFT_MASK) |
              hbf_field(ev->iq_shift, HBF_EV11_IQ_SHIFT_SHIFT, HBF_EV11_IQ_SHIFT_MASK);
  words[12] = hbf_field(ev->angle, HBF_EV12_ANGLE_SHIFT, HBF_EV12_ANGLE_MASK) |
              hbf_field(ev->angles, HBF_EV12_ANGLES_SHIFT, HBF_EV12_ANGLES_MASK) |
              hbf_field(ev->line_base, HBF_EV12_LINE_BASE_SHIFT, HBF_EV12_LINE_BASE_MASK);
}

/* unpack the 16 table words of an event; reserved bits are ignored */
static inline void hbf_event_unpack(const uint32_t words[HBF_EVT_WORDS], hbf_event_t *ev)
{
  ev->lines = hbf_get(words[0], HBF_EV0_LINES_SHIFT, HBF_EV0_LINES_MASK);
  ev->probe = hbf_get(words[0], HBF_EV0_PROBE_SHIFT, HBF_EV0_PROBE_MASK);
  ev->tx_mode = hbf_get(words[0], HBF_EV0_TX_MODE_SHIFT, HBF_EV0_TX_MODE_MASK);
  ev->frame_first = (words[0] & HBF_EV0_FRAME_FIRST) ? 1u : 0u;
  ev->frame_last = (words[0] & HBF_EV0_FRAME_LAST) ? 1u : 0u;
  ev->out_iq = (words[0] & HBF_EV0_OUT_IQ) ? 1u : 0u;
  ev->loss_cycles = hbf_get(words[0], HBF_EV0_LOSS_SHIFT, HBF_EV0_LOSS_MASK);
  ev->samples = hbf_get(words[1], HBF_EV1_SAMPLES_SHIFT, HBF_EV1_SAMPLES_MASK);
  ev->fs_khz = hbf_get(words[1], HBF_EV1_FS_KHZ_SHIFT, HBF_EV1_FS_KHZ_MASK);
  ev->fnum = hbf_get(words[2], HBF_EV2_FNUM_SHIFT, HBF_EV2_FNUM_MASK);
  ev->decim = hbf_get(words[2], HBF_EV2_DECIM_SHIFT, HBF_EV2_DECIM_MASK);
  ev->iq_taps = hbf_get(words[2], HBF_EV2_TAPS_SHIFT, HBF_EV2_TAPS_MASK);
  ev->iq_set = hbf_get(words[2], HBF_EV2_IQ_SET_SHIFT, HBF_EV2_IQ_SET_MASK);
  ev->interp_set = hbf_get(words[2], HBF_EV2_INTERP_SET_SHIFT, HBF_EV2_INTERP_SET_MASK);
  ev->sound_mps = hbf_get(words[3], HBF_EV3_SOUND_SHIFT, HBF_EV3_SOUND_MASK);
  ev->dir_cos = hbf_get(words[3], HBF_EV3_DIR_COS_SHIFT, HBF_EV3_DIR_COS_MASK);
  ev->line_pos0 = hbf_sext(words[4] & HBF_EV_LO16_MASK, 16);
  ev->line_pos_step = hbf_sext(words[4] >> HBF_EV_HI16_SHIFT, 16);
  ev->steer0 = hbf_sext(words[5] & HBF_EV_LO16_MASK, 16);
  ev->steer_step = hbf_sext(words[5] >> HBF_EV_HI16_SHIFT, 16);
  ev->tx_origin_x = hbf_sext(words[6], 24);
  ev->tx_source_x = hbf_sext(words[7], 24);
  ev->tx_source_z = hbf_sext(words[8], 24);
  ev->tx_angle = hbf_sext(words[9] & HBF_EV_LO16_MASK, 16);
  ev->delay_offset = hbf_sext(words[9] >> HBF_EV_HI16_SHIFT, 16);
  ev->nco_step = words[10];
  ev->rf_shift = hbf_get(words[11], HBF_EV11_RF_SHIFT_SHIFT, HBF_EV11_RF_SHIFT_MASK);
  ev->iq_shift = hbf_get(words[11], HBF_EV11_IQ_SHIFT_SHIFT, HBF_EV11_IQ_SHIFT_MASK);
  ev->angle = hbf_get(words[12], HBF_EV12_ANGLE_SHIFT, HBF_EV12_ANGLE_MASK);
  ev->angles = hbf_get(words[12], HBF_EV12_ANGLES_SHIFT, HBF_EV12_ANGLES_MASK);
  ev->line_base = hbf_get(words[12], HBF_EV12_LINE_BASE_SHIFT, HBF_EV12_LINE_BASE_MASK);
}

/*
 * Checker rules for one event, as applied on a swap request. Returns the
 * reason code of the first failing rule, or HBF_REASON_NONE. The delay-span
 * and engine-lag rules need the probe tables and are not covered here.
 */
static inline uint32_t hbf_event_check(const hbf_event_t *ev, uint32_t engines, uint32_t slots)
{
  uint32_t per_engine = (ev->lines + engines - 1u) / engines;

  if (ev->lines == 0u || ev->lines > engines * slots) {
    return HBF_REASON_LINES;
  }
  if (per_engine * ev->fs_khz > HBF_RATE_LIMIT_KHZ) {
    return HBF_REASON_RATE;
  }
  if (ev->samples < HBF_SAMPLES_MIN || ev->samples > HBF_SAMPLES_MAX) {
    return HBF_REASON_SAMPLES;
  }
  if (ev->fs_khz < HBF_FS_KHZ_MIN || ev->fs_khz > HBF_FS_KHZ_MAX) {
    return HBF_REASON_FS;
  }
  if (ev->fnum < HBF_FNUM_MIN || ev->fnum > HBF_FNUM_MAX) {
    return HBF_REASON_FNUM;
  }
  if (ev->decim < HBF_DECIM_MIN || ev->decim > HBF_DECIM_MAX) {
    return HBF_REASON_DECIM;
  }
  if (ev->iq_taps < HBF_TAPS_MIN || ev->iq_taps > HBF_TAPS_MAX) {
    return HBF_REASON_TAPS;
  }
  if (ev->tx_mode > HBF_TX_DIVERGING) {
    return HBF_REASON_TX_MODE;
  }
  return HBF_REASON_NONE;
}

/* hold-off figures of one entry, read from FIGURE_ENGINE, FIGURE_HEADROOM
   and FIGURE_TERMS */
typedef struct {
  uint32_t engine;
  uint32_t headroom;
  uint32_t prep;
  uint32_t change;
} hbf_figures_t;

static inline void hbf_figures_unpack(uint32_t engine_word, uint32_t headroom_word,
                                      uint32_t terms_word, hbf_figures_t *fig)
{
  fig->engine = engine_word & HBF_FIGURE_MAX;
  fig->headroom = headroom_word & HBF_FIGURE_MAX;
  fig->prep = hbf_get(terms_word, HBF_FIGURE_PREP_SHIFT, HBF_FIGURE_PREP_MASK);
  fig->change = hbf_get(terms_word, HBF_FIGURE_CHANGE_SHIFT, HBF_FIGURE_CHANGE_MASK);
}

/*
 * Timeline of a trigger sequence that keeps the hold-off's predicted start
 * delay at zero, in core cycles after the last trigger: when the engines are
 * free of the last event and of the one before, and when the seeds of the
 * last event are ready. start_latency is the number of cycles from a trigger
 * to its event start, which the caller sets from its front-end timing.
 */
typedef struct {
  int64_t free_last;
  int64_t free_before;
  int64_t prep_done;
  uint32_t start_latency;
} hbf_spacing_t;

static inline void hbf_spacing_reset(hbf_spacing_t *timeline)
{
  timeline->free_last = 0;
  timeline->free_before = 0;
  timeline->prep_done = 0;
  timeline->start_latency = 0;
}

/*
 * Least spacing in core cycles from the last trigger to the trigger of the
 * event with figures next, under the engine rule and the preparation rule of
 * the register manual (Trigger spacing), with one cycle for the trigger
 * synchronizer. A trigger at this spacing or later is never skipped by the
 * hold-off. The trigger must also wait for the rows that the last event
 * reads, which depend on its geometry.
 */
static inline uint32_t hbf_event_engine_spacing(const hbf_spacing_t *timeline,
                                                const hbf_figures_t *next)
{
  int64_t allocated = (int64_t)timeline->start_latency + HBF_HOLD_ALLOC_CYCLES;
  int64_t ready = timeline->free_before > timeline->prep_done ? timeline->free_before
                                                              : timeline->prep_done;

  if (allocated > ready) {
    ready = allocated;
  }
  int64_t least = timeline->free_last;

  ready += next->prep;
  if (ready > least) {
    least = ready;
  }
  if (least < 0) {
    least = 0;
  }
  return (uint32_t)least + 1u;
}

/* move the timeline to a trigger fired spacing cycles after the last one */
static inline void hbf_spacing_fire(hbf_spacing_t *timeline, const hbf_figures_t *next,
                                    uint32_t spacing)
{
  int64_t allocated = (int64_t)timeline->start_latency + HBF_HOLD_ALLOC_CYCLES;
  int64_t ready = timeline->free_before > timeline->prep_done ? timeline->free_before
                                                              : timeline->prep_done;

  if (allocated > ready) {
    ready = allocated;
  }

  timeline->free_before = timeline->free_last - spacing;
  timeline->prep_done = ready + next->prep - spacing;
  timeline->free_last = next->engine;
}

#endif
