#ifndef CB_SNN_REGS_H
#define CB_SNN_REGS_H

#include <stdint.h>

/* Every register is a 32-bit word at a byte offset from the block base. Writes must use all
 * four byte strobes. */

/* CONTROL AND STATUS */
#define CB_ID                      0x000u
#define CB_CTRL                    0x004u
#define CB_STATUS                  0x008u
#define CB_COMMIT                  0x00Cu

#define CB_ID_VALUE                0xCB5E0100u

#define CB_CTRL_PAUSE              (1u << 0)
#define CB_CTRL_SCRUB_EN           (1u << 1)
#define CB_CTRL_RESET              0x00000001u

#define CB_STATUS_PAUSED           (1u << 0)
#define CB_STATUS_WINDOW_OPEN      (1u << 1)
#define CB_STATUS_SEQ_BUSY         (1u << 2)
#define CB_STATUS_INIT_BUSY        (1u << 3)
#define CB_STATUS_COMMIT_PENDING   (1u << 4)
#define CB_STATUS_BACKLOG_SHIFT    8u
#define CB_STATUS_BACKLOG_MASK     (0x3Fu << CB_STATUS_BACKLOG_SHIFT)
#define CB_STATUS_PQ_USED_SHIFT    16u
#define CB_STATUS_PQ_USED_MASK     (0x7u << CB_STATUS_PQ_USED_SHIFT)

#define CB_COMMIT_SET              (1u << 0)

/* PER-WINDOW SHADOWS, taken at the next accepted window_start after a COMMIT */
#define CB_WIN_LENGTH              0x010u
#define CB_STEP_PERIOD             0x014u
#define CB_HIT_LATENCY             0x018u
#define CB_RELEASE_DELAY           0x01Cu
#define CB_L1_CFG                  0x020u
#define CB_L1_THR                  0x024u
#define CB_L2_CFG                  0x028u
#define CB_L2_THR                  0x02Cu
#define CB_RO_CFG                  0x030u
#define CB_RO_THR                  0x034u
#define CB_CLASS_THR               0x038u
#define CB_TRIG_CLASS_MASK         0x03Cu
#define CB_TRIG_LOGIT_THR          0x040u
#define CB_TRIG_LATENCY            0x044u
#define CB_SHED_INPUTS             0x048u
#define CB_SHED_SPIKES1            0x04Cu
#define CB_SHED_SPIKES2            0x050u

/* Field ranges. A write whose field value lies outside its range ends in an error and changes
 * nothing. A numeric shadow is checked on the whole written word, so a value above its *_MAX
 * ends in an error as well. */
#define CB_WIN_LENGTH_MIN          1u
#define CB_WIN_LENGTH_MAX          256u
#define CB_STEP_PERIOD_MIN         72u
#define CB_STEP_PERIOD_MAX         1023u
#define CB_HIT_LATENCY_MAX         1023u
#define CB_RELEASE_DELAY_MAX       4095u
#define CB_THR_MIN                 1u
#define CB_THR_MAX                 32767u
#define CB_TRIG_LATENCY_MAX        1023u
/* COMMIT needs 18 + caps of the new set below its own STEP_PERIOD and below that of every
 * allocated set, and 18 + caps of every allocated set below the new STEP_PERIOD */
#define CB_STEP_OVERHEAD           18u

#define CB_WIN_LENGTH_RESET        256u
#define CB_STEP_PERIOD_RESET       96u
#define CB_HIT_LATENCY_RESET       96u
#define CB_RELEASE_DELAY_RESET     384u
#define CB_LAYER_CFG_RESET         0x000000C0u
#define CB_THR_RESET               1024u
#define CB_CLASS_THR_RESET         0x1000u
#define CB_TRIG_CLASS_MASK_RESET   0xFFFFu
#define CB_TRIG_LOGIT_THR_RESET    0u
#define CB_TRIG_LATENCY_RESET      0u
#define CB_SHED_INPUTS_RESET       40u
#define CB_SHED_SPIKES1_RESET      16u
#define CB_SHED_SPIKES2_RESET      8u

/* L1_CFG, L2_CFG and RO_CFG */
#define CB_CFG_DECAY_SHIFT         0u
#define CB_CFG_DECAY_MASK          0xFFu
#define CB_CFG_IF                  (1u << 8)
#define CB_CFG_RESET_ZERO          (1u << 9)
#define CB_CFG_PER_NEURON_DECAY    (1u << 10)
#define CB_CFG_PER_NEURON_THR      (1u << 11)
#define CB_L2_CFG_RECUR_EN         (1u << 12)
#define CB_RO_CFG_SPIKE_MODE       (1u << 12)
#define CB_RO_CFG_RULE_SHIFT       13u
#define CB_RO_CFG_RULE_MASK        (0x3u << CB_RO_CFG_RULE_SHIFT)

#define CB_RULE_ARGMAX             0u
#define CB_RULE_FIRST              1u
#define CB_RULE_THR_ARGMAX         2u
#define CB_RULE_LOGIT              3u

#define CB_THR_MASK                0x7FFFu
#define CB_CLASS_THR_MASK          0xFFFFu
#define CB_TRIG_LATENCY_MASK       0x3FFu
#define CB_SHED_INPUTS_MASK        0x1FFu
#define CB_SHED_SPIKES1_MASK       0xFFu
#define CB_SHED_SPIKES2_MASK       0x7Fu

/* LIVE SETTINGS */
#define CB_MASK_CFG                0x060u
#define CB_RELEASE_STEPS           0x064u
#define CB_STEP_BUDGET             0x068u

#define CB_MASK_CFG_MASK_ON_SHIFT      0u
#define CB_MASK_CFG_MASK_ON_MASK       (0x7Fu << CB_MASK_CFG_MASK_ON_SHIFT)
#define CB_MASK_CFG_MASK_OFF_SHIFT     8u
#define CB_MASK_CFG_MASK_OFF_MASK      (0x7Fu << CB_MASK_CFG_MASK_OFF_SHIFT)
#define CB_MASK_CFG_STUCK_STEPS_SHIFT  16u
#define CB_MASK_CFG_STUCK_STEPS_MASK   (0xFFu << CB_MASK_CFG_STUCK_STEPS_SHIFT)
#define CB_MASK_CFG_RESET              0x00200830u
#define CB_RELEASE_STEPS_RESET         128u
#define CB_STEP_BUDGET_RESET           96u

/* INTERRUPTS */
#define CB_IRQ_STATUS              0x080u  /* write 1 to clear */
#define CB_IRQ_ENABLE              0x084u

#define CB_IRQ_DED                 (1u << 0)
#define CB_IRQ_PARITY              (1u << 1)
#define CB_IRQ_REC_DROP            (1u << 2)
#define CB_IRQ_TRIG_LATE           (1u << 3)
#define CB_IRQ_TRIG_DROP           (1u << 4)  /* never set within the specified limits */
#define CB_IRQ_WIN_REFUSED         (1u << 5)
#define CB_IRQ_RELEASE_MISS        (1u << 6)
#define CB_IRQ_OVERRUN             (1u << 7)
#define CB_IRQ_DEGRADED            (1u << 8)
#define CB_IRQ_STUCK               (1u << 9)
#define CB_IRQ_RECORD              (1u << 10)
#define CB_IRQ_SEC                 (1u << 11)
#define CB_IRQ_ALL                 0x00000FFFu

/* COUNTERS, 32-bit, saturating, cleared only by reset */
#define CB_CNT_ACCEPTED            0x100u
#define CB_CNT_REJ_PARITY          0x104u
#define CB_CNT_REJ_RANGE           0x108u
#define CB_CNT_REJ_TIMESTAMP       0x10Cu
#define CB_CNT_REJ_DUPLICATE       0x110u
#define CB_CNT_REJ_THRESHOLD       0x114u
#define CB_CNT_MASKED              0x118u
#define CB_CNT_BINNED              0x11Cu
#define CB_CNT_SHED                0x120u
#define CB_CNT_WIN_OPENED          0x124u
#define CB_CNT_WIN_REFUSED         0x128u
#define CB_CNT_RELEASE_MISS        0x12Cu
#define CB_CNT_STEPS               0x130u
#define CB_CNT_SHED_STEPS          0x134u
#define CB_CNT_SPIKES_DROPPED      0x138u
#define CB_CNT_STEP_OVERRUN        0x13Cu
#define CB_CNT_STEP_MAX            0x140u  /* largest step length seen, in cycles */
#define CB_CNT_RECORDS             0x144u
#define CB_CNT_RECORDS_DROPPED     0x148u
#define CB_CNT_TRIGGERS            0x14Cu
#define CB_CNT_TRIG_LATE           0x150u
#define CB_CNT_TRIG_DROPPED        0x154u  /* 0 within the specified limits */
#define CB_CNT_SEC_CORRECTED       0x158u
#define CB_CNT_DED                 0x15Cu
#define CB_CNT_PARITY_ERRORS       0x160u
#define CB_CNT_SCRUB_CORRECTED     0x164u
#define CB_CNT_SCRUB_DED           0x168u
#define CB_CNT_POOL_STALL          0x16Cu  /* cycles */
#define CB_CNT_STUCK_EVENTS        0x170u
#define CB_CNT_COUNT               29u
#define CB_CNT_MAX                 0xFFFFFFFFu

/* CHANNEL STATUS, channel c in word c / 32, bit c % 32 */
#define CB_MASK_STATUS(k)          (0x200u + 4u * (uint32_t)(k))
#define CB_STUCK_STATUS(k)         (0x220u + 4u * (uint32_t)(k))  /* write 1 to clear */
#define CB_STATUS_WORDS            8u

/* TABLE ACCESS, only while STATUS.PAUSED */
#define CB_TBL_INDEX               0x300u
#define CB_TBL_DATA(k)             (0x304u + 4u * (uint32_t)(k))  /* k = 0..3, DATA0 is bits 31:0 */
#define CB_TBL_CMD                 0x314u

#define CB_TBL_INDEX_SHIFT         0u
#define CB_TBL_INDEX_MASK          0xFFFu
#define CB_TBL_SEL_SHIFT           16u
#define CB_TBL_SEL_MASK            (0x3u << CB_TBL_SEL_SHIFT)
#define CB_TBL_SEL_CHANNEL         0u
#define CB_TBL_SEL_WEIGHT          1u
#define CB_TBL_SEL_NEURON          2u

#define CB_TBL_CMD_WRITE           1u
#define CB_TBL_CMD_READ            2u

#define CB_TBL_INDEX_WORD(sel, index) \
  ((((uint32_t)(sel)) << CB_TBL_SEL_SHIFT) | ((uint32_t)(index) & CB_TBL_INDEX_MASK))

/* Channel word (index = channel) */
#define CB_CH_PEDESTAL_SHIFT       0u
#define CB_CH_PEDESTAL_MASK        (0xFFu << CB_CH_PEDESTAL_SHIFT)
#define CB_CH_THRESHOLD_SHIFT      8u
#define CB_CH_THRESHOLD_MASK       (0xFFu << CB_CH_THRESHOLD_SHIFT)
#define CB_CH_INPUT_SHIFT          16u
#define CB_CH_INPUT_MASK           (0xFFu << CB_CH_INPUT_SHIFT)
#define CB_CH_MAPPED               (1u << 24)
#define CB_CH_ENABLE               (1u << 25)
#define CB_CH_MAX_FAN_IN           4u  /* mapped channels per input */

/* Weight row (index = core * 512 + row), lane l in bits 8l+7:8l of DATA0..3 */
#define CB_WEIGHT_INDEX(core, row) ((uint32_t)(core) * 512u + (uint32_t)(row))
#define CB_WEIGHT_LANES            16u
#define CB_W1_ROW(input)           ((uint32_t)(input))
#define CB_W2_ROW(l1_neuron)       (256u + (uint32_t)(l1_neuron))  /* cores 0 to 3 */
#define CB_WREC_ROW(l2_neuron)     (384u + (uint32_t)(l2_neuron))  /* cores 0 to 3 */
#define CB_W3_ROW(l2_neuron)       (256u + (uint32_t)(l2_neuron))  /* core 4 */
#define CB_ROWS_L2_CORE            448u
#define CB_ROWS_RO_CORE            320u
#define CB_ROWS_L1_CORE            256u

/* Neuron word (index = layer * 256 + neuron) */
#define CB_NEURON_INDEX(layer, n)  ((uint32_t)(layer) * 256u + (uint32_t)(n))
#define CB_LAYER_L1                0u
#define CB_LAYER_L2                1u
#define CB_LAYER_RO                2u
#define CB_NRN_THR_SHIFT           0u
#define CB_NRN_THR_MASK            (0x7FFFu << CB_NRN_THR_SHIFT)
#define CB_NRN_DECAY_SHIFT         16u
#define CB_NRN_DECAY_MASK          (0xFFu << CB_NRN_DECAY_SHIFT)

#endif /* CB_SNN_REGS_H */
