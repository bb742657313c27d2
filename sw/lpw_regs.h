#ifndef LPW_REGS_H
#define LPW_REGS_H

#include <stddef.h>
#include <stdint.h>

/* REGISTER OFFSETS */
#define LPW_REG_ID            0x0000u
#define LPW_REG_VERSION       0x0004u
#define LPW_REG_CTRL          0x0008u
#define LPW_REG_STATUS        0x000Cu
#define LPW_REG_KILL_GLOBAL   0x0010u
#define LPW_REG_KILL_SESSION  0x0014u
#define LPW_REG_AUDIT_HIGH    0x0018u
#define LPW_REG_STALL_LIMIT   0x001Cu
#define LPW_REG_LIVE_ORDERS   0x0020u
#define LPW_REG_FREE_POINTERS 0x0024u
#define LPW_REG_TBL_SEL       0x0040u
#define LPW_REG_TBL_INDEX     0x0044u
#define LPW_REG_TBL_CMD       0x0048u
#define LPW_REG_TBL_DATA(w)   (0x0080u + 4u * (uint32_t)(w))
#define LPW_REG_REJECT_COUNT(r) (0x0100u + 4u * (uint32_t)(r))
#define LPW_REG_EVENT_COUNT(e)  (0x0200u + 4u * (uint32_t)(e))
#define LPW_REG_MODE(a)       (0x1000u + 4u * (uint32_t)(a))

#define LPW_TBL_DATA_WORDS 16u

/* Fixed values and reset values */
#define LPW_ID_VALUE            0x4C505752u
#define LPW_VERSION_VALUE       0x00010000u
#define LPW_AUDIT_HIGH_DEFAULT  16u
#define LPW_STALL_LIMIT_DEFAULT 256u

/* CTRL, write only, reads as zero */
#define LPW_CTRL_COMMIT         (1u << 0)
#define LPW_CTRL_CLEAR_COUNTERS (1u << 1)

/* STATUS, read only */
#define LPW_STATUS_INIT_DONE           (1u << 0)
#define LPW_STATUS_COMMIT_BUSY         (1u << 1)
#define LPW_STATUS_FAIL_CLOSED         (1u << 2)
#define LPW_STATUS_KILL_GLOBAL         (1u << 3)
#define LPW_STATUS_BANK                (1u << 4)
#define LPW_STATUS_KILL_SESSION_SHIFT  8u
#define LPW_STATUS_KILL_SESSION_MASK   (0xFFu << 8)
#define LPW_STATUS_TBL_BUSY            (1u << 16)

/* KILL_GLOBAL [0], KILL_SESSION [7:0] one bit a session */
#define LPW_KILL_GLOBAL_EN 1u

/* TBL_CMD */
#define LPW_TBL_CMD_READ  1u
#define LPW_TBL_CMD_WRITE 2u
#define LPW_TBL_CMD_BUSY  (1u << 31)
#define LPW_TBL_CMD_ERROR (1u << 30)

/* MODE registers, bits [1:0] */
#define LPW_MODE_MASK 0x3u

/* AXI4-Lite responses */
#define LPW_RESP_OKAY   0u
#define LPW_RESP_SLVERR 2u

/* SIZES AT FULL BUILD */
#define LPW_NUM_PORTS     8u
#define LPW_NUM_SESSIONS  8u
#define LPW_NUM_ACCOUNTS  512u
#define LPW_INST_BUCKETS  4096u
#define LPW_INST_SLOTS    2u
#define LPW_POS_SETS      4096u
#define LPW_POS_WAYS      4u
#define LPW_IDX_BUCKETS   4096u
#define LPW_IDX_SLOTS     8u
#define LPW_NUM_RECORDS   32768u
#define LPW_AUDIT_DEPTH   32u

/* ACCOUNT MODES */
enum lpw_mode {
  LPW_MODE_ENFORCE = 0,
  LPW_MODE_MONITOR = 1,
  LPW_MODE_DRAIN = 2,
  LPW_MODE_KILLED = 3
};

/* TABLE IDS */
enum lpw_table {
  LPW_TBL_NONE = 0,
  LPW_TBL_INSTRUMENT = 1,
  LPW_TBL_REFPRICE = 2,
  LPW_TBL_SESSION_CFG = 3,
  LPW_TBL_ACCOUNT_LIM = 4,
  LPW_TBL_SESSION_RATE = 5,
  LPW_TBL_ACCOUNT_ST = 6,
  LPW_TBL_POSITION = 7,
  LPW_TBL_RECORD = 8,
  LPW_TBL_MOVE_INST = 9,
  LPW_TBL_FIRM_LIM = 10,
  LPW_TBL_FIRM_ST = 11,
  LPW_TBL_MODE = 12,
  LPW_TBL_SESSION_ST = 13
};

/* TABLE ENTRY FIELDS
 * Each field is given by its lowest bit and width in the 512-bit data block,
 * where bit b lives in TBL_DATA word b / 32 at bit b % 32. Fields of the
 * writable tables sit inside one word, or on two whole words when 64 bits wide.
 * Order record fields are packed and cross word boundaries, so use
 * lpw_field_get and lpw_field_set for those. */
#define LPW_FIELD(name, lsb, width) \
  enum { name##_LSB = (lsb), name##_WIDTH = (width) };

/* Instrument slot, index = way * buckets * 2 + bucket * 2 + slot */
LPW_FIELD(LPW_INST_INSTRUMENT, 0, 32)
LPW_FIELD(LPW_INST_VALID, 32, 1)
LPW_FIELD(LPW_INST_RESTRICTED, 33, 1)
LPW_FIELD(LPW_INST_COLLAR_MODE, 34, 2)
LPW_FIELD(LPW_INST_LOT_SHIFT, 36, 5)
LPW_FIELD(LPW_INST_COLLAR_FRAC, 48, 16)
LPW_FIELD(LPW_INST_LOT_INV, 64, 32)
LPW_FIELD(LPW_INST_LOT_MAX, 96, 32)
LPW_FIELD(LPW_INST_COLLAR_TICKS, 128, 32)

enum lpw_collar_mode {
  LPW_COLLAR_OFF = 0,
  LPW_COLLAR_TICKS = 1,
  LPW_COLLAR_FRACTION = 2
};

/* Reference price of an instrument slot, same index as the slot */
LPW_FIELD(LPW_REFPRICE_PRICE, 0, 64)
LPW_FIELD(LPW_REFPRICE_VALID, 64, 1)

/* Session configuration, shadow bank, index = port * 8 + session */
#define LPW_SESSION_CFG_INDEX(port, session) (8u * (uint32_t)(port) + (uint32_t)(session))
LPW_FIELD(LPW_SESSION_CFG_ACCOUNT, 0, 9)
LPW_FIELD(LPW_SESSION_CFG_ENABLE, 9, 1)

/* Account limits, shadow bank, index = account */
LPW_FIELD(LPW_LIM_CREDIT_LIMIT, 0, 64)
LPW_FIELD(LPW_LIM_LONG_LIMIT, 64, 64)
LPW_FIELD(LPW_LIM_SHORT_LIMIT, 128, 64)
LPW_FIELD(LPW_LIM_MAX_NOTIONAL, 192, 64)
LPW_FIELD(LPW_LIM_MIN_NOTIONAL, 256, 64)
LPW_FIELD(LPW_LIM_MAX_QTY, 320, 32)
LPW_FIELD(LPW_LIM_BUY_ALLOW, 352, 1)
LPW_FIELD(LPW_LIM_SELL_ALLOW, 353, 1)
LPW_FIELD(LPW_LIM_TYPE_ALLOW, 360, 8)
LPW_FIELD(LPW_LIM_RATE_INTERVAL, 384, 32)
LPW_FIELD(LPW_LIM_RATE_BURST, 416, 32)

/* Session rate parameters, shadow bank, index = session */
LPW_FIELD(LPW_SESSION_RATE_INTERVAL, 0, 32)
LPW_FIELD(LPW_SESSION_RATE_BURST, 32, 32)

/* Account state, read only, index = account */
LPW_FIELD(LPW_ACCOUNT_ST_CREDIT_USED, 0, 64)
LPW_FIELD(LPW_ACCOUNT_ST_RATE_TAT, 64, 64)

/* Session rate bucket, read only, index = session */
LPW_FIELD(LPW_SESSION_ST_RATE_TAT, 0, 64)

/* Position, read only, index = set * 4 + way */
#define LPW_POSITION_INDEX(set, way) (LPW_POS_WAYS * (uint32_t)(set) + (uint32_t)(way))
LPW_FIELD(LPW_POSITION_LONG, 0, 64)
LPW_FIELD(LPW_POSITION_SHORT, 64, 64)
LPW_FIELD(LPW_POSITION_LIVE, 128, 16)
LPW_FIELD(LPW_POSITION_INSTRUMENT, 160, 32)
LPW_FIELD(LPW_POSITION_ACCOUNT, 192, 9)
LPW_FIELD(LPW_POSITION_VALID, 224, 1)

/* Firm limit and firm total, index 0 */
LPW_FIELD(LPW_FIRM_LIMIT, 0, 64)
LPW_FIELD(LPW_FIRM_USED, 0, 64)

/* Account mode, index = account */
LPW_FIELD(LPW_TBL_MODE_MODE, 0, 2)

/* Instrument move, data word 0 holds the destination slot index */
LPW_FIELD(LPW_MOVE_INST_DEST, 0, 16)

/* Order record, read only, index = record pointer */
LPW_FIELD(LPW_REC_FILLED, 0, 32)
LPW_FIELD(LPW_REC_NEW_NOTIONAL_RES, 32, 63)
LPW_FIELD(LPW_REC_NEW_QTY, 95, 32)
LPW_FIELD(LPW_REC_NOTIONAL_RES, 127, 63)
LPW_FIELD(LPW_REC_QTY, 190, 32)
LPW_FIELD(LPW_REC_ORDER_TYPE, 222, 3)
LPW_FIELD(LPW_REC_SIDE, 225, 1)
LPW_FIELD(LPW_REC_INSTRUMENT, 226, 32)
LPW_FIELD(LPW_REC_POS_WAY, 258, 2)
LPW_FIELD(LPW_REC_POS_SET, 260, 12)
LPW_FIELD(LPW_REC_ACCOUNT, 272, 9)
LPW_FIELD(LPW_REC_TOKEN, 281, 32)
LPW_FIELD(LPW_REC_SESSION, 313, 3)
LPW_FIELD(LPW_REC_OWNER, 316, 3)
LPW_FIELD(LPW_REC_CANCEL_PENDING, 319, 1)
LPW_FIELD(LPW_REC_REPLACE_PENDING, 320, 1)
LPW_FIELD(LPW_REC_STATE, 321, 2)
LPW_FIELD(LPW_REC_WALK_ACCOUNT, 352, 9)
LPW_FIELD(LPW_REC_WALK_SESSION, 361, 3)
LPW_FIELD(LPW_REC_WALK_CANCEL_PENDING, 364, 1)
LPW_FIELD(LPW_REC_WALK_LIVE, 365, 1)

enum lpw_rec_state {
  LPW_REC_FREE = 0,
  LPW_REC_LIVE = 1
};

static inline uint64_t lpw_field_get(const uint32_t data[LPW_TBL_DATA_WORDS], unsigned lsb,
                                     unsigned width)
{
  uint64_t value = 0;
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    value |= (uint64_t)((data[bit / 32u] >> (bit % 32u)) & 1u) << i;
  }
  return value;
}

static inline void lpw_field_set(uint32_t data[LPW_TBL_DATA_WORDS], unsigned lsb, unsigned width,
                                 uint64_t value)
{
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    uint32_t mask = 1u << (bit % 32u);
    if ((value >> i) & 1u) {
      data[bit / 32u] |= mask;
    } else {
      data[bit / 32u] &= ~mask;
    }
  }
}

/* REASON CODES, lower code wins */
enum lpw_reason {
  LPW_RSN_ACCEPT = 0,
  LPW_RSN_FRAMING = 1,
  LPW_RSN_BAD_TYPE = 2,
  LPW_RSN_BAD_SESSION = 3,
  LPW_RSN_SESSION_DISABLED = 4,
  LPW_RSN_FAIL_CLOSED = 5,
  LPW_RSN_KILL_GLOBAL = 6,
  LPW_RSN_KILL_SESSION = 7,
  LPW_RSN_KILL_ACCOUNT = 8,
  LPW_RSN_DRAIN = 9,
  LPW_RSN_QTY_ZERO = 10,
  LPW_RSN_QTY_MAX = 11,
  LPW_RSN_LOT_SIZE = 12,
  LPW_RSN_NOTIONAL = 13,
  LPW_RSN_COLLAR = 14,
  LPW_RSN_NO_REF_PRICE = 15,
  LPW_RSN_RESTRICTED = 16,
  LPW_RSN_SIDE_NOT_PERMITTED = 17,
  LPW_RSN_TYPE_NOT_PERMITTED = 18,
  LPW_RSN_UNKNOWN_INSTRUMENT = 19,
  LPW_RSN_UNKNOWN_TOKEN = 20,
  LPW_RSN_NOT_OWNER = 21,
  LPW_RSN_REPLACE_MISMATCH = 22,
  LPW_RSN_REPLACE_PENDING = 23,
  LPW_RSN_CANCEL_PENDING = 24,
  LPW_RSN_REPLACE_HELD = 25,
  LPW_RSN_REPLACE_BELOW_FILLED = 26,
  LPW_RSN_DUP_TOKEN = 27,
  LPW_RSN_INDEX_FULL = 28,
  LPW_RSN_RECORDS_FULL = 29,
  LPW_RSN_POSITION_SET_FULL = 30,
  LPW_RSN_OVERFLOW = 31,
  LPW_RSN_POSITION_LIMIT = 32,
  LPW_RSN_CREDIT_LIMIT = 33,
  LPW_RSN_FIRM_LIMIT = 34,
  LPW_RSN_RATE_SESSION = 35,
  LPW_RSN_RATE_ACCOUNT = 36,
  LPW_RSN_LATE_ABORT = 37,
  LPW_RSN_ACCOUNT_UNSETTLED = 38,
  LPW_NUM_REASONS = 39
};

/* EVENT COUNTERS */
enum lpw_event {
  LPW_EVT_FILL = 0,
  LPW_EVT_CANCEL_ACK = 1,
  LPW_EVT_REPLACE_ACK = 2,
  LPW_EVT_EXCH_REJECT = 3,
  LPW_EVT_UNSOL_CANCEL = 4,
  LPW_EVT_UNKNOWN_TOKEN = 5,
  LPW_EVT_UNEXPECTED = 6,
  LPW_EVT_MALFORMED_RPT = 7,
  LPW_EVT_OVERFILL = 8,
  LPW_EVT_SATURATION = 9,
  LPW_EVT_LATE_ABORT = 10,
  LPW_EVT_RELEASE = 11,
  LPW_EVT_MALFORMED_FEED = 12,
  LPW_EVT_FEED_UNKNOWN = 13,
  LPW_EVT_ORDER_END = 14,
  LPW_EVT_POSITION_FREE = 15,
  LPW_EVT_REPORT_HOLD = 16,
  LPW_NUM_EVENTS = 17
};

/* MESSAGE TYPES */
#define LPW_MSG_NEW        0x01u
#define LPW_MSG_REPLACE    0x02u
#define LPW_MSG_CANCEL     0x03u
#define LPW_MSG_REJECT     0x04u
#define LPW_RPT_FILL         0x11u
#define LPW_RPT_CANCEL_ACK   0x12u
#define LPW_RPT_REPLACE_ACK  0x13u
#define LPW_RPT_EXCH_REJECT  0x14u
#define LPW_RPT_UNSOL_CANCEL 0x15u
#define LPW_MSG_REFPRICE     0x21u

/* REFERENCE PRICE UPDATE, two beats on the feed port */
#define LPW_REFPRICE_BEAT0(instrument) \
  (((uint64_t)(uint32_t)(instrument) << 32) | LPW_MSG_REFPRICE)
#define LPW_REFPRICE_BEAT1(price) ((uint64_t)(int64_t)(price))

/* A readback of ACCOUNT_ST, POSITION, FIRM_ST, SESSION_ST or RECORD waits at most
 * this many granted order slots before the arbiter leaves one empty for it. */
#define LPW_READBACK_SLOTS 4u

/* AUDIT RECORDS, beat 0 fields */
#define LPW_AUD_TIME16(b0)   ((uint32_t)((b0) & 0xFFFFu))
#define LPW_AUD_TYPE(b0)     ((uint32_t)(((b0) >> 16) & 0x3u))
#define LPW_AUD_PORT(b0)     ((uint32_t)(((b0) >> 18) & 0x7u))
#define LPW_AUD_SESSION(b0)  ((uint32_t)(((b0) >> 21) & 0x7u))
#define LPW_AUD_REASON(b0)   ((uint32_t)(((b0) >> 24) & 0x3Fu))
#define LPW_AUD_KIND(b0)     ((uint32_t)(((b0) >> 30) & 0x3u))
#define LPW_AUD_TOKEN(b0)    ((uint32_t)((b0) >> 32))
/* beat 1 of a verdict record */
#define LPW_AUD_CREDIT_USED(b1) ((b1) & 0x7FFFFFFFFFFFFFFFull)
#define LPW_AUD_ACCEPT(b1)      ((uint32_t)((b1) >> 63))

enum lpw_audit_type {
  LPW_AUD_VERDICT = 1,
  LPW_AUD_FAIL_CLOSED = 2,
  LPW_AUD_TIME_BASE = 3
};

enum lpw_msg_kind {
  LPW_KIND_INVALID = 0,
  LPW_KIND_NEW = 1,
  LPW_KIND_REPLACE = 2,
  LPW_KIND_CANCEL = 3
};

/* HASHES */
/* CRC-32C, reflected, initial value and final XOR all ones */
static inline uint32_t lpw_crc32c(const uint8_t *bytes, size_t count)
{
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < count; i++) {
    crc ^= bytes[i];
    for (int b = 0; b < 8; b++) {
      crc = (crc & 1u) ? (crc >> 1) ^ 0x82F63B78u : crc >> 1;
    }
  }
  return ~crc;
}

static inline uint32_t lpw_inst_hash(uint32_t instrument)
{
  uint8_t bytes[4];
  for (int i = 0; i < 4; i++) {
    bytes[i] = (uint8_t)(instrument >> (8 * i));
  }
  return lpw_crc32c(bytes, 4);
}

/* Bucket of an instrument in way 0 or 1; buckets is a power of two */
static inline uint32_t lpw_inst_bucket(uint32_t instrument, unsigned way, uint32_t buckets)
{
  uint32_t hash = lpw_inst_hash(instrument);
  return (way ? (hash >> 16) : hash) & (buckets - 1u);
}

static inline uint32_t lpw_inst_slot_index(unsigned way, uint32_t bucket, unsigned slot,
                                           uint32_t buckets)
{
  return (uint32_t)way * buckets * LPW_INST_SLOTS + bucket * LPW_INST_SLOTS + slot;
}

static inline uint32_t lpw_pos_hash(uint32_t instrument, uint32_t account)
{
  uint8_t bytes[6];
  for (int i = 0; i < 4; i++) {
    bytes[i] = (uint8_t)(instrument >> (8 * i));
  }
  bytes[4] = (uint8_t)account;
  bytes[5] = (uint8_t)(account >> 8);
  return lpw_crc32c(bytes, 6);
}

static inline uint32_t lpw_pos_set(uint32_t instrument, uint32_t account, uint32_t sets)
{
  return lpw_pos_hash(instrument, account) & (sets - 1u);
}

static inline uint32_t lpw_token_hash(uint32_t token, uint32_t session)
{
  uint8_t bytes[5];
  for (int i = 0; i < 4; i++) {
    bytes[i] = (uint8_t)(token >> (8 * i));
  }
  bytes[4] = (uint8_t)session;
  return lpw_crc32c(bytes, 5);
}

/* Token index bucket in sub-table 0 or 1 */
static inline uint32_t lpw_token_bucket(uint32_t token, uint32_t session, unsigned sub_table,
                                        uint32_t buckets)
{
  uint32_t hash = lpw_token_hash(token, session);
  return (sub_table ? (hash >> 16) : hash) & (buckets - 1u);
}

#endif
