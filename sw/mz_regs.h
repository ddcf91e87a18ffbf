/* Mainz-TOE register and command definitions */

#ifndef MZ_REGS_H
#define MZ_REGS_H

#include <stdint.h>

/*
 * Registers sit on the 32-bit AXI4-Lite port at byte offsets below. A read
 * of an unmapped offset returns 0 and a write to it or to a read-only
 * register is ignored, both with an OKAY response. Byte strobes are
 * honoured. The register port takes transfers from the second edge after
 * reset is released, so that STATUS can be polled. Every other port waits
 * until initialization has ended.
 */

#define MZ_REG_ID                   0x000u
#define MZ_REG_CONFIG               0x004u
#define MZ_REG_CTRL                 0x008u
#define MZ_REG_STATUS               0x00cu
#define MZ_REG_KILL_LO              0x010u
#define MZ_REG_KILL_HI              0x014u
#define MZ_REG_TOD_OFFSET           0x018u
#define MZ_REG_TIMER_TICK           0x020u
#define MZ_REG_RTO_INIT             0x024u
#define MZ_REG_RTO_MIN              0x028u
#define MZ_REG_RTO_MAX              0x02cu
#define MZ_REG_RETRY_LIMIT          0x030u
#define MZ_REG_DELACK               0x034u
#define MZ_REG_KEEPALIVE_IDLE       0x038u
#define MZ_REG_KEEPALIVE_INTVL      0x03cu
#define MZ_REG_KEEPALIVE_PROBES     0x040u
#define MZ_REG_PERSIST              0x044u
#define MZ_REG_FIRE_WAIT_LIMIT      0x048u
#define MZ_REG_HANDBACK_DRAIN_LIMIT 0x04cu
#define MZ_REG_TS_SHIFT           0x050u
#define MZ_REG_IRQ_STATUS           0x060u
#define MZ_REG_IRQ_ENABLE           0x064u
#define MZ_REG_CMDQ_SPACE           0x068u
#define MZ_REG_STAMP_NEXT           0x06cu
#define MZ_REG_STAT_BASE            0x100u
#define MZ_REG_STAT(index)          (MZ_REG_STAT_BASE + 4u * (uint32_t)(index))

#define MZ_ID_VALUE 0x4d5a0100u

/* CONFIG, read-only: sizes of the build */
#define MZ_CONFIG_SESSIONS_SHIFT       0
#define MZ_CONFIG_SESSIONS_MASK        0xffu
#define MZ_CONFIG_TEMPLATES_DIV8_SHIFT 8
#define MZ_CONFIG_TEMPLATES_DIV8_MASK  0xffu
#define MZ_CONFIG_TRIGGERS_DIV8_SHIFT  16
#define MZ_CONFIG_TRIGGERS_DIV8_MASK   0xffffu

/* CTRL, cleared by reset. Commands wait in the queue while ENABLE is 0 */
#define MZ_CTRL_ENABLE   (1u << 0)
#define MZ_CTRL_KILL_ALL (1u << 1)

/* STATUS, read-only. CMDQ_EMPTY means every written command has been dispatched */
#define MZ_STATUS_READY      (1u << 0)
#define MZ_STATUS_CMDQ_EMPTY (1u << 1)

/*
 * IRQ_STATUS and IRQ_ENABLE. EVENT follows the event stream (set while an
 * event beat is waiting) and ignores writes. The other causes are sticky
 * and cleared by writing 1. irq is the OR of IRQ_STATUS & IRQ_ENABLE.
 */
#define MZ_IRQ_EVENT     (1u << 0)
#define MZ_IRQ_CMD_ERROR (1u << 1)
#define MZ_IRQ_DDR_ERROR (1u << 2)
#define MZ_IRQ_RX_DROP   (1u << 3)

/* Writable widths of the narrow registers; the other bits read 0 */
#define MZ_TIMER_TICK_MASK       0xffffu
#define MZ_RETRY_LIMIT_MASK      0xffu
#define MZ_DELACK_MASK           0xffffu
#define MZ_KEEPALIVE_PROBES_MASK 0xffu
#define MZ_FIRE_WAIT_LIMIT_MASK  0xffffu
#define MZ_IRQ_MASK              0xfu

/*
 * Reset values. Timer registers count timer ticks (TIMER_TICK cycles each,
 * 1 us at 575 MHz). KEEPALIVE_IDLE of 0 disables keepalive; two hours
 * (7,200,000,000 ticks) does not fit, and the largest count is about 71.6
 * minutes.
 */
#define MZ_TIMER_TICK_RESET           575u
#define MZ_RTO_INIT_RESET             1000000u
#define MZ_RTO_MIN_RESET              200000u
#define MZ_RTO_MAX_RESET              60000000u
#define MZ_RETRY_LIMIT_RESET          8u
#define MZ_DELACK_RESET               40000u
#define MZ_KEEPALIVE_IDLE_RESET       0u
#define MZ_KEEPALIVE_INTVL_RESET      1000000u
#define MZ_KEEPALIVE_PROBES_RESET     5u
#define MZ_PERSIST_RESET              200000u
#define MZ_FIRE_WAIT_LIMIT_RESET      2000u
#define MZ_HANDBACK_DRAIN_LIMIT_RESET 100000u
#define MZ_TS_SHIFT_RESET             20u

/* Statistics counters, 32-bit, wrapping, read-only, cleared by reset */
enum mz_stat {
  MZ_STAT_TX_FRAMES = 0,
  MZ_STAT_TX_ABORTS = 1,
  MZ_STAT_FIRES = 2,
  MZ_STAT_REFUSALS = 3,
  MZ_STAT_HOST_SEGS = 4,
  MZ_STAT_RESENDS = 5,
  MZ_STAT_RX_FRAMES = 6,
  MZ_STAT_RX_BAD_CSUM = 7,
  MZ_STAT_RX_NO_ROOM = 8,
  MZ_STAT_RX_OOO = 9,
  MZ_STAT_RX_RAW = 10,
  MZ_STAT_DDR_ERRORS = 11,
  MZ_STAT_CMD_ERRORS = 12,
  MZ_STAT_TICKS = 13,
  MZ_STAT_TICK_HOLDS = 14,
  MZ_STAT_EVENTS = 15,
  MZ_STAT_COUNT = 16
};

/*
 * Command window on the 128-bit AXI4 port. Bursts must be INCR or FIXED
 * with 16-byte beats, and a write burst must end with wlast on beat awlen.
 * Anything else, and any beat outside the two regions, is answered SLVERR
 * and its data is dropped (reads return zero).
 *
 * Command queue: every write beat is one 128-bit command word, appended in
 * order whatever its address or strobes. A full queue holds wready low.
 * Reads are answered SLVERR.
 *
 * Host transmit buffer: read and write with byte strobes. A write response
 * is sent only once its data is in the buffer. Whole-word beats are taken
 * at one per cycle, partial words at one per two cycles.
 */
#define MZ_WIN_CMDQ_BASE 0x00000u
#define MZ_WIN_CMDQ_SIZE 0x10000u
#define MZ_WIN_HBUF_BASE 0x10000u
#define MZ_CMDQ_WORDS    64u
#define MZ_WORD_BYTES    16u

/* Host transmit buffer size of each build */
#define MZ_HBUF_BYTES_FULL   65536u
#define MZ_HBUF_BYTES_LAYOUT 16384u

/*
 * 128-bit words. Byte i of a command or event word is bits 8i+7..8i, so a
 * word is 16 bytes in little-endian order, or two uint64_t with bits 63..0
 * first. Each field below has a bit position in the word (_LSB) and a width
 * (_WIDTH); mz_get and mz_put handle fields that cross the 64-bit halves.
 */
typedef struct {
  uint64_t half[2];
} mz_word_t;

static inline uint64_t mz_field_mask(unsigned width) {
  return (width >= 64u) ? ~(uint64_t)0 : (((uint64_t)1 << width) - 1u);
}

static inline uint64_t mz_get(const mz_word_t *word, unsigned lsb, unsigned width) {
  unsigned index = lsb / 64u;
  unsigned shift = lsb % 64u;
  uint64_t value = word->half[index] >> shift;
  if (shift != 0u && index == 0u && shift + width > 64u) {
    value |= word->half[1] << (64u - shift);
  }
  return value & mz_field_mask(width);
}

static inline void mz_put(mz_word_t *word, unsigned lsb, unsigned width, uint64_t value) {
  unsigned index = lsb / 64u;
  unsigned shift = lsb % 64u;
  uint64_t mask = mz_field_mask(width);
  value &= mask;
  word->half[index] = (word->half[index] & ~(mask << shift)) | (value << shift);
  if (shift != 0u && index == 0u && shift + width > 64u) {
    word->half[1] = (word->half[1] & ~(mask >> (64u - shift))) | (value >> (64u - shift));
  }
}

#define MZ_GET(word, field)        mz_get((word), field##_LSB, field##_WIDTH)
#define MZ_PUT(word, field, value) mz_put((word), field##_LSB, field##_WIDTH, (value))

/* Session modes, sides, conditions and speculation */
#define MZ_MODE_TCP     0u
#define MZ_MODE_AES128  1u
#define MZ_MODE_AES256  2u
#define MZ_SIDE_BID     0u
#define MZ_SIDE_ASK     1u
#define MZ_COND_ANY     0u
#define MZ_COND_LE      1u
#define MZ_COND_LT      2u
#define MZ_COND_GE      3u
#define MZ_COND_GT      4u
#define MZ_COND_EQ      5u
#define MZ_SPEC_NONE    0u
#define MZ_SPEC_HEADER  1u

/* Command opcodes and their lengths in words */
#define MZ_OP_NOP          0x00u
#define MZ_OP_SESS_INSTALL 0x01u
#define MZ_OP_SESS_HANDBACK 0x02u
#define MZ_OP_TMPL_LOAD    0x03u
#define MZ_OP_ARM          0x04u
#define MZ_OP_DISARM       0x05u
#define MZ_OP_MODIFY       0x06u
#define MZ_OP_HOST_SEND    0x07u
#define MZ_OP_RAW_SEND     0x08u
#define MZ_OP_CTR_SET      0x09u

#define MZ_CMD_MAX_WORDS          8u
#define MZ_WORDS_SESS_INSTALL     8u
#define MZ_WORDS_SESS_HANDBACK    1u
#define MZ_WORDS_ARM              2u
#define MZ_WORDS_DISARM           1u
#define MZ_WORDS_MODIFY           2u
#define MZ_WORDS_HOST_SEND        1u
#define MZ_WORDS_RAW_SEND         1u
#define MZ_WORDS_CTR_SET          1u
#define MZ_WORDS_TMPL_LOAD(npatch) (1u + ((unsigned)(npatch) + 3u) / 4u)

/*
 * Every command completes with one DONE event. NOP is one word and
 * completes once every earlier command has completed. An unknown opcode
 * completes with BAD_OPCODE, and a WORDS field that does not match the
 * opcode with BAD_LENGTH. Such a command consumes WORDS words (one when
 * WORDS is 0) and reaches no unit. TMPL_LOAD with more than 8 patches
 * matches no word count of 1 to 3, so it completes with BAD_LENGTH.
 */
#define MZ_WORDS_NOP              1u

/* Head word, common to every command */
#define MZ_CMD_OPCODE_LSB 0
#define MZ_CMD_OPCODE_WIDTH 8
#define MZ_CMD_WORDS_LSB 8
#define MZ_CMD_WORDS_WIDTH 8
#define MZ_CMD_TAG_LSB 16
#define MZ_CMD_TAG_WIDTH 16

/* SESS_INSTALL word 0 */
#define MZ_INSTALL_W0_SID_LSB 32
#define MZ_INSTALL_W0_SID_WIDTH 6
#define MZ_INSTALL_W0_MODE_LSB 40
#define MZ_INSTALL_W0_MODE_WIDTH 2
#define MZ_INSTALL_W0_VLAN_EN_LSB 44
#define MZ_INSTALL_W0_VLAN_EN_WIDTH 1
#define MZ_INSTALL_W0_TS_EN_LSB 45
#define MZ_INSTALL_W0_TS_EN_WIDTH 1
#define MZ_INSTALL_W0_VLAN_TCI_LSB 48
#define MZ_INSTALL_W0_VLAN_TCI_WIDTH 16
#define MZ_INSTALL_W0_MSS_LSB 64
#define MZ_INSTALL_W0_MSS_WIDTH 16
#define MZ_INSTALL_W0_PEER_WSCALE_LSB 80
#define MZ_INSTALL_W0_PEER_WSCALE_WIDTH 4
#define MZ_INSTALL_W0_OWN_WSCALE_LSB 84
#define MZ_INSTALL_W0_OWN_WSCALE_WIDTH 4
#define MZ_INSTALL_W0_CWND_FLOOR_LSB 88
#define MZ_INSTALL_W0_CWND_FLOOR_WIDTH 8
#define MZ_INSTALL_W0_RATE_BURST_LSB 96
#define MZ_INSTALL_W0_RATE_BURST_WIDTH 16
#define MZ_INSTALL_W0_RATE_PERIOD_LSB 112
#define MZ_INSTALL_W0_RATE_PERIOD_WIDTH 16

/* SESS_INSTALL word 1 */
#define MZ_INSTALL_W1_DST_MAC_LSB 0
#define MZ_INSTALL_W1_DST_MAC_WIDTH 48
#define MZ_INSTALL_W1_SRC_MAC_LSB 48
#define MZ_INSTALL_W1_SRC_MAC_WIDTH 48
#define MZ_INSTALL_W1_TS_RECENT_LSB 96
#define MZ_INSTALL_W1_TS_RECENT_WIDTH 32

/* SESS_INSTALL word 2 */
#define MZ_INSTALL_W2_SRC_IP_LSB 0
#define MZ_INSTALL_W2_SRC_IP_WIDTH 32
#define MZ_INSTALL_W2_DST_IP_LSB 32
#define MZ_INSTALL_W2_DST_IP_WIDTH 32
#define MZ_INSTALL_W2_SRC_PORT_LSB 64
#define MZ_INSTALL_W2_SRC_PORT_WIDTH 16
#define MZ_INSTALL_W2_DST_PORT_LSB 80
#define MZ_INSTALL_W2_DST_PORT_WIDTH 16
#define MZ_INSTALL_W2_SND_NXT_LSB 96
#define MZ_INSTALL_W2_SND_NXT_WIDTH 32

/* SESS_INSTALL word 3 */
#define MZ_INSTALL_W3_RCV_NXT_LSB 0
#define MZ_INSTALL_W3_RCV_NXT_WIDTH 32
#define MZ_INSTALL_W3_PEER_WND_LSB 32
#define MZ_INSTALL_W3_PEER_WND_WIDTH 16
#define MZ_INSTALL_W3_RCV_WND_LSB 48
#define MZ_INSTALL_W3_RCV_WND_WIDTH 16
#define MZ_INSTALL_W3_REC_SEQ_LSB 64
#define MZ_INSTALL_W3_REC_SEQ_WIDTH 64

/* SESS_INSTALL words 4 and 5 hold key bits 127..0 and 255..128 */
#define MZ_INSTALL_KEY_LO_WORD 4
#define MZ_INSTALL_KEY_HI_WORD 5

/* SESS_INSTALL word 6; the IV is split at bit 64 */
#define MZ_INSTALL_W6_IV_LO_LSB 0
#define MZ_INSTALL_W6_IV_LO_WIDTH 64
#define MZ_INSTALL_W6_IV_HI_LSB 64
#define MZ_INSTALL_W6_IV_HI_WIDTH 32
#define MZ_INSTALL_W6_TS_OFFSET_LSB 96
#define MZ_INSTALL_W6_TS_OFFSET_WIDTH 32

/* SESS_INSTALL word 7 */
#define MZ_INSTALL_W7_RING_BASE_LSB 0
#define MZ_INSTALL_W7_RING_BASE_WIDTH 40
#define MZ_INSTALL_W7_RING_LOG2_LSB 40
#define MZ_INSTALL_W7_RING_LOG2_WIDTH 8
#define MZ_INSTALL_W7_IP_TTL_LSB 48
#define MZ_INSTALL_W7_IP_TTL_WIDTH 8
#define MZ_INSTALL_W7_IP_TOS_LSB 56
#define MZ_INSTALL_W7_IP_TOS_WIDTH 8
#define MZ_INSTALL_W7_IP_ID_LSB 64
#define MZ_INSTALL_W7_IP_ID_WIDTH 16

/* SESS_HANDBACK */
#define MZ_HANDBACK_SID_LSB 32
#define MZ_HANDBACK_SID_WIDTH 6

/* TMPL_LOAD head word, then one word of four patch descriptors per four patches */
#define MZ_TMPL_LOAD_TMPL_LSB 32
#define MZ_TMPL_LOAD_TMPL_WIDTH 9
#define MZ_TMPL_LOAD_SID_LSB 48
#define MZ_TMPL_LOAD_SID_WIDTH 6
#define MZ_TMPL_LOAD_LEN_LSB 64
#define MZ_TMPL_LOAD_LEN_WIDTH 9
#define MZ_TMPL_LOAD_NPATCH_LSB 80
#define MZ_TMPL_LOAD_NPATCH_WIDTH 4
#define MZ_TMPL_LOAD_HBUF_OFFSET_LSB 88
#define MZ_TMPL_LOAD_HBUF_OFFSET_WIDTH 16

/* Patch descriptor i of a descriptor word starts at bit 32 * (i % 4) */
#define MZ_PATCH_DESC_BITS 32
#define MZ_PATCH_OFFSET_LSB 0
#define MZ_PATCH_OFFSET_WIDTH 8
#define MZ_PATCH_WIDTH_LSB 8
#define MZ_PATCH_WIDTH_WIDTH 5
#define MZ_PATCH_KIND_LSB 13
#define MZ_PATCH_KIND_WIDTH 4
#define MZ_PATCH_ARG_LSB 24
#define MZ_PATCH_ARG_WIDTH 8

#define MZ_PATCH_BIN_CTR   0u
#define MZ_PATCH_ASCII_CTR 1u
#define MZ_PATCH_BCD_TIME  2u
#define MZ_PATCH_SUM8      3u
#define MZ_PATCH_TICK_BIN  4u

#define MZ_TICK_FIELD_INSTR     0u
#define MZ_TICK_FIELD_SIDE      1u
#define MZ_TICK_FIELD_PRICE     2u
#define MZ_TICK_FIELD_QTY       3u
#define MZ_TICK_FIELD_FEED_SEQ  4u
#define MZ_TICK_FIELD_FEED_TIME 5u

#define MZ_MAX_PATCHES 8u

/* ARM and MODIFY word 0 */
#define MZ_ARM_W0_TRG_LSB 32
#define MZ_ARM_W0_TRG_WIDTH 12
#define MZ_ARM_W0_TMPL_LSB 48
#define MZ_ARM_W0_TMPL_WIDTH 9
#define MZ_ARM_W0_SIDE_LSB 64
#define MZ_ARM_W0_SIDE_WIDTH 1
#define MZ_ARM_W0_COND_LSB 65
#define MZ_ARM_W0_COND_WIDTH 3
#define MZ_ARM_W0_SPEC_LSB 68
#define MZ_ARM_W0_SPEC_WIDTH 1
#define MZ_ARM_W0_FIRES_LSB 72
#define MZ_ARM_W0_FIRES_WIDTH 8
#define MZ_ARM_W0_INSTR_LSB 88
#define MZ_ARM_W0_INSTR_WIDTH 32

/* ARM and MODIFY word 1: signed price in units of 1e-8 */
#define MZ_ARM_W1_PRICE_LSB 0
#define MZ_ARM_W1_PRICE_WIDTH 64

/* DISARM */
#define MZ_DISARM_TRG_LSB 32
#define MZ_DISARM_TRG_WIDTH 12

/* HOST_SEND and RAW_SEND */
#define MZ_SEND_SID_LSB 48
#define MZ_SEND_SID_WIDTH 6
#define MZ_SEND_HBUF_OFFSET_LSB 64
#define MZ_SEND_HBUF_OFFSET_WIDTH 16
#define MZ_SEND_LEN_LSB 80
#define MZ_SEND_LEN_WIDTH 16

/* CTR_SET */
#define MZ_CTR_SET_SID_LSB 32
#define MZ_CTR_SET_SID_WIDTH 6
#define MZ_CTR_SET_CTR_LSB 40
#define MZ_CTR_SET_CTR_WIDTH 8
#define MZ_CTR_SET_VALUE_LSB 64
#define MZ_CTR_SET_VALUE_WIDTH 64

/* Completion statuses */
#define MZ_ST_OK            0x00u
#define MZ_ST_BAD_OPCODE    0x01u
#define MZ_ST_BAD_LENGTH    0x02u
#define MZ_ST_BAD_FIELD     0x03u
#define MZ_ST_NO_SESSION    0x04u
#define MZ_ST_NO_TEMPLATE   0x05u
#define MZ_ST_NO_TRIGGER    0x06u
#define MZ_ST_BUSY          0x07u
#define MZ_ST_TABLE_FULL    0x08u
#define MZ_ST_TRG_EXISTS    0x09u
#define MZ_ST_TMPL_IN_USE   0x0au
#define MZ_ST_PATCH_LIMIT   0x0bu
#define MZ_ST_SESS_ACTIVE   0x0cu
#define MZ_ST_HANDED_BACK   0x0du
#define MZ_ST_NOT_READY     0x0eu
#define MZ_ST_SESS_MISMATCH 0x0fu

/* DISARM outcome against a tick in flight */
#define MZ_DISARM_WON       0u
#define MZ_DISARM_LOST      1u
#define MZ_DISARM_EXHAUSTED 2u

/* Refusal reasons */
#define MZ_RSN_PEER_WINDOW 0u
#define MZ_RSN_CWND        1u
#define MZ_RSN_RING        2u
#define MZ_RSN_RATE        3u
#define MZ_RSN_KILL        4u
#define MZ_RSN_SESSION     5u
#define MZ_RSN_STALE       6u
#define MZ_RSN_QUEUE_FULL  7u
#define MZ_RSN_DESC        8u

/* Handback reasons */
#define MZ_HB_HOST        0u
#define MZ_HB_RST         1u
#define MZ_HB_FIN         2u
#define MZ_HB_RETRIES     3u
#define MZ_HB_KEEPALIVE   4u
#define MZ_HB_DDR_ERROR   5u
#define MZ_HB_DRAIN_LIMIT 6u

/*
 * Event stream: 128-bit beats with tlast on the last beat of each event.
 * tkeep is all ones except on the last beat of RX and RX_RAW. The DONE
 * events of SESS_INSTALL, SESS_HANDBACK, HOST_SEND and RAW_SEND come in the
 * order these commands finish, and every other DONE in command order. The
 * FIRED events of one tick follow arming order, and a REFUSED event comes
 * when its refusal is decided, in no fixed place among the others.
 */
#define MZ_EVT_DONE     0x01u
#define MZ_EVT_FIRED    0x02u
#define MZ_EVT_REFUSED  0x03u
#define MZ_EVT_RX       0x04u
#define MZ_EVT_RX_RAW   0x05u
#define MZ_EVT_HANDBACK 0x06u

/* First beat, common to every event */
#define MZ_EVT_TYPE_LSB 0
#define MZ_EVT_TYPE_WIDTH 8
#define MZ_EVT_BEATS_LSB 8
#define MZ_EVT_BEATS_WIDTH 8

/* DONE, one beat */
#define MZ_DONE_TAG_LSB 16
#define MZ_DONE_TAG_WIDTH 16
#define MZ_DONE_OPCODE_LSB 32
#define MZ_DONE_OPCODE_WIDTH 8
#define MZ_DONE_STATUS_LSB 40
#define MZ_DONE_STATUS_WIDTH 8
#define MZ_DONE_DETAIL_LSB 64
#define MZ_DONE_DETAIL_WIDTH 64

/* FIRED beat 0 */
#define MZ_FIRED_B0_SID_LSB 16
#define MZ_FIRED_B0_SID_WIDTH 6
#define MZ_FIRED_B0_TRG_LSB 24
#define MZ_FIRED_B0_TRG_WIDTH 12
#define MZ_FIRED_B0_TMPL_LSB 40
#define MZ_FIRED_B0_TMPL_WIDTH 9
#define MZ_FIRED_B0_REC_LSB 64
#define MZ_FIRED_B0_REC_WIDTH 64

/* FIRED beat 1: PTP time of the first frame beat, nanoseconds then seconds */
#define MZ_FIRED_B1_TIME_NS_LSB 0
#define MZ_FIRED_B1_TIME_NS_WIDTH 32
#define MZ_FIRED_B1_TIME_SEC_LSB 32
#define MZ_FIRED_B1_TIME_SEC_WIDTH 48
#define MZ_FIRED_B1_SEQ_LSB 80
#define MZ_FIRED_B1_SEQ_WIDTH 32
#define MZ_FIRED_B1_LEN_LSB 112
#define MZ_FIRED_B1_LEN_WIDTH 16

/* REFUSED, one beat */
#define MZ_REFUSED_SID_LSB 16
#define MZ_REFUSED_SID_WIDTH 6
#define MZ_REFUSED_TRG_LSB 24
#define MZ_REFUSED_TRG_WIDTH 12
#define MZ_REFUSED_REASON_LSB 36
#define MZ_REFUSED_REASON_WIDTH 4
#define MZ_REFUSED_TMPL_LSB 44
#define MZ_REFUSED_TMPL_WIDTH 9

/* RX and RX_RAW head beat, then ceil(len / 16) payload beats */
#define MZ_RX_SID_LSB 16
#define MZ_RX_SID_WIDTH 6
#define MZ_RX_FLAGS_LSB 24
#define MZ_RX_FLAGS_WIDTH 8
#define MZ_RX_LEN_LSB 32
#define MZ_RX_LEN_WIDTH 16
#define MZ_RX_SEQ_LSB 48
#define MZ_RX_SEQ_WIDTH 32

/* HANDBACK beat 0 */
#define MZ_HANDBACK_B0_SID_LSB 16
#define MZ_HANDBACK_B0_SID_WIDTH 6
#define MZ_HANDBACK_B0_REASON_LSB 24
#define MZ_HANDBACK_B0_REASON_WIDTH 4
#define MZ_HANDBACK_B0_SND_NXT_LSB 32
#define MZ_HANDBACK_B0_SND_NXT_WIDTH 32
#define MZ_HANDBACK_B0_SND_UNA_LSB 64
#define MZ_HANDBACK_B0_SND_UNA_WIDTH 32
#define MZ_HANDBACK_B0_RCV_NXT_LSB 96
#define MZ_HANDBACK_B0_RCV_NXT_WIDTH 32

/* HANDBACK beat 1 */
#define MZ_HANDBACK_B1_REC_SEQ_LSB 0
#define MZ_HANDBACK_B1_REC_SEQ_WIDTH 64
#define MZ_HANDBACK_B1_TS_RECENT_LSB 64
#define MZ_HANDBACK_B1_TS_RECENT_WIDTH 32
#define MZ_HANDBACK_B1_PARTIAL_BYTES_LSB 96
#define MZ_HANDBACK_B1_PARTIAL_BYTES_WIDTH 16
#define MZ_HANDBACK_B1_PEER_WND_LSB 112
#define MZ_HANDBACK_B1_PEER_WND_WIDTH 16

#endif /* MZ_REGS_H */
