#ifndef MBST_REGS_H
#define MBST_REGS_H

#include <stdint.h>

/* register offsets from the block base */
#define MBST_ID              0x000u
#define MBST_KEY             0x004u
#define MBST_LOCK            0x008u
#define MBST_BOOT_STATUS     0x00Cu
#define MBST_SESSION_STATUS  0x010u
#define MBST_SESSION_CTRL    0x014u
#define MBST_BUDGET          0x018u
#define MBST_RESET_POLICY    0x01Cu
#define MBST_FAULT_STATUS    0x020u
#define MBST_FAULT_CLASS0    0x024u
#define MBST_FAULT_CLASS1    0x028u
#define MBST_FAULT_IRQ_EN    0x02Cu
#define MBST_FAULT_INJECT    0x030u
#define MBST_EVENT_STATUS    0x034u
#define MBST_RQ_STATUS       0x038u
#define MBST_RQ_THRESHOLD    0x03Cu
#define MBST_RQ_DATA(n)      (0x040u + 4u * (n))
#define MBST_RQ_POP          0x050u
#define MBST_PARITY_INJECT   0x054u
#define MBST_QUIESCE_CFG     0x058u
#define MBST_CLOCK_CFG       0x05Cu
#define MBST_FUSE_CTRL       0x060u
#define MBST_FUSE_STATUS     0x064u
#define MBST_TRIM_STATUS     0x068u
#define MBST_BUILD           0x06Cu
#define MBST_CAPTURE_TABLE0  0x070u
#define MBST_CAPTURE_TABLE1  0x074u
#define MBST_DUMP_BASE       0x078u
#define MBST_DUMP_SIZE       0x07Cu
#define MBST_DUMP_LIMIT      0x080u
#define MBST_DUMP_TIMEOUT    0x084u
#define MBST_DUMP_PTR        0x088u
#define MBST_DUMP_STATUS     0x08Cu

#define MBST_ID_VALUE        0x4D420100u
#define MBST_KEY_FIRST       0x4D425354u
#define MBST_KEY_SECOND      0xB2BDACABu

/* LOCK */
#define MBST_LOCK_LOCKED     (1u << 0)

/* BOOT_STATUS */
#define MBST_BOOT_DONE       (1u << 0)
#define MBST_BOOT_VALID      (1u << 1)
#define MBST_BOOT_FALLBACK   (1u << 2)
#define MBST_BOOT_BYPASS     (1u << 3)
#define MBST_BOOT_CAUSE(v)   (((v) >> 4) & 0xFu)
#define MBST_BOOT_ENTRIES(v) (((v) >> 16) & 0xFFu)
#define MBST_BOOT_CAUSE_SHIFT   4u
#define MBST_BOOT_CAUSE_MASK    (0xFu << MBST_BOOT_CAUSE_SHIFT)
#define MBST_BOOT_INDEX_SHIFT   8u
#define MBST_BOOT_INDEX_MASK    (0xFFu << MBST_BOOT_INDEX_SHIFT)
#define MBST_BOOT_ENTRIES_SHIFT 16u
#define MBST_BOOT_ENTRIES_MASK  (0xFFu << MBST_BOOT_ENTRIES_SHIFT)

/* failing record, or failing seed block for the seed block causes */
#define MBST_BOOT_INDEX(v)   (((v) & MBST_BOOT_INDEX_MASK) >> MBST_BOOT_INDEX_SHIFT)
#define MBST_BOOT_RECORD(v)  MBST_BOOT_INDEX(v)

enum mbst_boot_cause {
  MBST_BOOT_CAUSE_NONE = 0,
  MBST_BOOT_CAUSE_AXI_ERROR = 1,
  MBST_BOOT_CAUSE_HEADER_CRC = 2,
  MBST_BOOT_CAUSE_HEADER_FIELD = 3,
  MBST_BOOT_CAUSE_RECORD_CRC = 4,
  MBST_BOOT_CAUSE_RECORD_TYPE = 5,
  MBST_BOOT_CAUSE_RANGE = 6,
  MBST_BOOT_CAUSE_OFFLINE_COUNT = 7,
  MBST_BOOT_CAUSE_WATCHDOG = 8,
  MBST_BOOT_CAUSE_SEED_CRC = 9,
  MBST_BOOT_CAUSE_SEED_ORDER = 10,
  MBST_BOOT_CAUSE_SEED_FIELD = 11
};

/* SESSION_STATUS and SESSION_CTRL */
#define MBST_SESSION_STATE(v)   ((v) & 0x7u)
#define MBST_SESSION_TARGET(v)  (((v) >> 4) & 0x1Fu)
#define MBST_SESSION_START      (1u << 8)
#define MBST_TARGET_CLOCK_UNIT  16u

enum mbst_session_state {
  MBST_SESSION_RESET = 0,
  MBST_SESSION_BOOT = 1,
  MBST_SESSION_OFFLINE = 2,
  MBST_SESSION_IDLE = 3,
  MBST_SESSION_ONLINE = 4,
  MBST_SESSION_CLOSING = 5
};

/* RESET_POLICY, 2 bits per partition */
#define MBST_POLICY(v, p)    (((v) >> (2u * (p))) & 0x3u)
#define MBST_POLICY_NONE     0u
#define MBST_POLICY_ALWAYS   1u
#define MBST_POLICY_ON_FAIL  2u

/* fault sources, bit positions in FAULT_STATUS and FAULT_IRQ_EN */
enum mbst_fault_source {
  MBST_FAULT_LBIST_FAIL = 0,
  MBST_FAULT_LBIST_TIMEOUT = 1,
  MBST_FAULT_MBIST_FAIL = 2,
  MBST_FAULT_MBIST_TIMEOUT = 3,
  MBST_FAULT_OSC_FAIL = 4,
  MBST_FAULT_OSC_TIMEOUT = 5,
  MBST_FAULT_BOOT_FALLBACK = 6,
  MBST_FAULT_BOOT_WATCHDOG = 7,
  MBST_FAULT_FUSE_CRC = 8, /* every corrupt fuse word, a class mismatch included */
  MBST_FAULT_LOCK_TIMEOUT = 9,
  MBST_FAULT_LOCK_LOSS = 10,
  MBST_FAULT_CLKSEL_TIMEOUT = 11,
  MBST_FAULT_QUIESCE_TIMEOUT = 12,
  MBST_FAULT_QUIESCE_LOSS = 13,
  MBST_FAULT_KEY_SEQUENCE = 14,
  MBST_FAULT_PARITY = 15,
  MBST_FAULT_CAPTURE_TIMEOUT = 16,
  MBST_FAULT_SCAN_DUMP = 17
};

#define MBST_FAULT_SOURCES         18u
#define MBST_FAULT_SOURCE_MASK     0x0003FFFFu

#define MBST_FAULT_INJECTED_REC    (1u << 30)
#define MBST_FAULT_INJECTED_UNREC  (1u << 31)
#define MBST_IRQ_EN_SESSION_DONE   (1u << 29)
#define MBST_IRQ_EN_QUEUE_LEVEL    (1u << 30)
#define MBST_INJECT_REC            (1u << 0)
#define MBST_INJECT_UNREC          (1u << 1)
#define MBST_EVENT_SESSION_DONE    (1u << 0)

#define MBST_CLASS_NONE            0u
#define MBST_CLASS_RECOVERABLE     1u
#define MBST_CLASS_UNRECOVERABLE   2u

/* class of source s, 2 bits in FAULT_CLASS0 or FAULT_CLASS1 */
#define MBST_FAULT_CLASS_REG(s)    (MBST_FAULT_CLASS0 + 4u * ((uint32_t)(s) >> 4))
#define MBST_FAULT_CLASS_SHIFT(s)  (2u * ((uint32_t)(s) & 0xFu))
#define MBST_FAULT_CLASS1_RESET    0x5u

/* RQ_STATUS */
#define MBST_RQ_LEVEL(v)     ((v) & 0x7Fu)
#define MBST_RQ_EMPTY        (1u << 8)
#define MBST_RQ_FULL         (1u << 9)
#define MBST_RQ_SEQ_SHIFT    16u
#define MBST_RQ_SEQ_MASK     (0xFFu << MBST_RQ_SEQ_SHIFT)
#define MBST_RQ_SEQ(v)       (((v) & MBST_RQ_SEQ_MASK) >> MBST_RQ_SEQ_SHIFT)

/* RQ_POP, the head sequence number read from RQ_STATUS */
#define MBST_RQ_POP_SEQ_MASK 0xFFu
#define MBST_RQ_POP_VALUE(seq) ((uint32_t)(seq) & MBST_RQ_POP_SEQ_MASK)

/* QUIESCE_CFG and CLOCK_CFG */
#define MBST_QUIESCE_CFG_VALUE(debounce, timeout_kcycles) \
  (((uint32_t)(timeout_kcycles) << 16) | ((uint32_t)(debounce) & 0xFFFFu))
#define MBST_CLOCK_CFG_VALUE(lock_kcycles, clksel_cycles) \
  (((uint32_t)(clksel_cycles) << 16) | ((uint32_t)(lock_kcycles) & 0xFFFFu))

/* FUSE_CTRL, FUSE_STATUS and TRIM_STATUS */
#define MBST_FUSE_PROGRAM_ENABLE (1u << 0)
#define MBST_FUSE_LOAD_DONE      (1u << 0)
#define MBST_FUSE_BAD_WORDS(v)   (((v) >> 8) & 0xFFu)
#define MBST_TRIM_COARSE(v)      ((v) & 0x1Fu)
#define MBST_TRIM_FINE(v)        (((v) >> 5) & 0x7Fu)
#define MBST_TRIM_TEMP(v)        (((v) >> 12) & 0xFu)

/* CAPTURE_TABLE0 and CAPTURE_TABLE1, entry e at byte e % 4 of its register */
#define MBST_CAPTURE_ENTRIES       8u
#define MBST_CAPTURE_TABLE(e)      (MBST_CAPTURE_TABLE0 + 4u * ((e) >> 2))
#define MBST_CAPTURE_ENTRY(v, e)   (((v) >> (8u * ((e) & 3u))) & 0x1Fu)
#define MBST_CAPTURE_TABLE0_RESET  0x01010301u
#define MBST_CAPTURE_TABLE1_RESET  0x01010101u

/* capture procedure, one byte of a capture table register or record */
#define MBST_CAPTURE_MASK(c)       ((c) & 0xFu)
#define MBST_CAPTURE_LOS           (1u << 4)
#define MBST_CAPTURE_PROC(mask, los) \
  (((los) ? MBST_CAPTURE_LOS : 0u) | ((uint32_t)(mask) & 0xFu))

/* DUMP_BASE, DUMP_SIZE, DUMP_LIMIT, DUMP_TIMEOUT and DUMP_PTR */
#define MBST_DUMP_ALIGN            128u
#define MBST_DUMP_ALIGN_MASK       0x7Fu
#define MBST_DUMP_LIMIT_MAX        0x00100000u
#define MBST_DUMP_LIMIT_MASK       0x001FFFFFu
#define MBST_DUMP_TIMEOUT_MASK     0xFFFFu
#define MBST_DUMP_TIMEOUT_RESET    0x400u

/* DUMP_STATUS */
#define MBST_DUMP_BUSY             (1u << 0)
#define MBST_DUMP_HUNG             (1u << 1)
#define MBST_DUMP_NEXT_SEQ_SHIFT   8u
#define MBST_DUMP_NEXT_SEQ_MASK    (0xFFu << MBST_DUMP_NEXT_SEQ_SHIFT)
#define MBST_DUMP_NEXT_SEQ(v)      (((v) & MBST_DUMP_NEXT_SEQ_MASK) >> MBST_DUMP_NEXT_SEQ_SHIFT)

/* dump status, in the result record and the dump header */
enum mbst_dump_status {
  MBST_DUMP_STATUS_NONE = 0,
  MBST_DUMP_STATUS_COMPLETE = 1,
  MBST_DUMP_STATUS_TRUNCATED = 2,
  MBST_DUMP_STATUS_BUSY = 3,
  MBST_DUMP_STATUS_BUS_ERROR = 4,
  MBST_DUMP_STATUS_INCOMPLETE = 5,
  MBST_DUMP_STATUS_HUNG = 6,
  MBST_DUMP_STATUS_OPEN = 7
};

/* dump region: a 128-byte header slot, then 16 bytes per word from its start */
#define MBST_DUMP_MAGIC            0x4D424450u
#define MBST_DUMP_SLOT_BYTES       128u
#define MBST_DUMP_HEADER_BYTES     32u
#define MBST_DUMP_HEADER_BEATS     4u
#define MBST_DUMP_WORD_BYTES       16u
#define MBST_DUMP_WORD_OFFSET(w)   (MBST_DUMP_SLOT_BYTES + MBST_DUMP_WORD_BYTES * (uint32_t)(w))

/* dump header, 64-bit beat b at byte 8b of the region */
#define MBST_DUMP_HDR_MAGIC(b0)         ((uint32_t)((uint64_t)(b0) & 0xFFFFFFFFu))
#define MBST_DUMP_HDR_SEQ(b0)           ((uint32_t)(((uint64_t)(b0) >> 32) & 0xFFu))
#define MBST_DUMP_HDR_STATUS(b0)        ((uint32_t)(((uint64_t)(b0) >> 40) & 0x7u))
#define MBST_DUMP_HDR_ENTRY(b0)         ((uint32_t)(((uint64_t)(b0) >> 48) & 0x7Fu))
#define MBST_DUMP_HDR_PARTITION(b0)     ((uint32_t)(((uint64_t)(b0) >> 56) & 0xFu))
#define MBST_DUMP_HDR_LENGTH(b1)        ((uint32_t)((uint64_t)(b1) & 0xFFFFFFFFu))
#define MBST_DUMP_HDR_CHAIN_LENGTH(b1)  ((uint32_t)(((uint64_t)(b1) >> 32) & 0x3FFu))
#define MBST_DUMP_HDR_INTERVAL_LOG(b1)  ((uint32_t)(((uint64_t)(b1) >> 42) & 0x1Fu))
#define MBST_DUMP_HDR_FIRST_PATTERN(b2) ((uint32_t)((uint64_t)(b2) & 0xFFFFFFu))
#define MBST_DUMP_HDR_PATTERNS(b2)      ((uint32_t)(((uint64_t)(b2) >> 24) & 0xFFFFFFu))
#define MBST_DUMP_HDR_INTERVAL(b3)      ((uint32_t)((uint64_t)(b3) & 0xFFFFFFu))
#define MBST_DUMP_HDR_WORDS(b3)         ((uint32_t)(((uint64_t)(b3) >> 32) & 0xFFFFFFFFu))

/* flash record types */
enum mbst_record_type {
  MBST_RECORD_TEST = 0x01,
  MBST_RECORD_SIGNATURES = 0x02,
  MBST_RECORD_MICROCODE = 0x03,
  MBST_RECORD_XMASK = 0x04,
  MBST_RECORD_RANGE_MASK = 0x05,
  MBST_RECORD_TRIM_TABLE = 0x06,
  MBST_RECORD_SEED_BLOCK = 0x07,
  MBST_RECORD_CAPTURE_TABLE = 0x08,
  MBST_RECORD_DUMP_BUFFER = 0x09
};

/* dump buffer record, byte offsets; bytes 18 to 27 are reserved and 0 */
#define MBST_DUMP_RECORD_BASE_OFFSET     4u
#define MBST_DUMP_RECORD_SIZE_OFFSET     8u
#define MBST_DUMP_RECORD_LIMIT_OFFSET    12u
#define MBST_DUMP_RECORD_TIMEOUT_OFFSET  16u
#define MBST_DUMP_RECORD_RESERVED_OFFSET 18u
#define MBST_DUMP_RECORD_RESERVED_BYTES  10u

/* microcode record: instruction i at payload bits [48i+47:48i], bytes 4 + 6i to 9 + 6i */
#define MBST_UCODE_DEPTH               32u
#define MBST_UCODE_RECORD_INSTRS       4u
#define MBST_INSTR_BITS                48u
#define MBST_INSTR_BYTES               6u
#define MBST_UCODE_INSTR_OFFSET(i)     (4u + MBST_INSTR_BYTES * (i))
#define MBST_INSTR_MASK                0xFFFFFFFFFFFFull

/* march instruction */
#define MBST_INSTR_DOWN                (1ull << 0)
#define MBST_INSTR_LAST_OP_SHIFT       1u
#define MBST_INSTR_ELEMENT_SHIFT       4u
#define MBST_INSTR_SOLID               (1ull << 6)
#define MBST_INSTR_END                 (1ull << 7)
#define MBST_INSTR_OP_SHIFT(i)         (8u + 5u * (i))
#define MBST_MARCH_OPS                 8u

#define MBST_INSTR_LAST_OP(v)  ((uint32_t)(((uint64_t)(v) >> MBST_INSTR_LAST_OP_SHIFT) & 0x7u))
#define MBST_INSTR_ELEMENT(v)  ((uint32_t)(((uint64_t)(v) >> MBST_INSTR_ELEMENT_SHIFT) & 0x3u))
#define MBST_INSTR_OP(v, i)    ((uint32_t)(((uint64_t)(v) >> MBST_INSTR_OP_SHIFT(i)) & 0x1Fu))

enum mbst_element {
  MBST_ELEMENT_ONE_PORT = 0,
  MBST_ELEMENT_TWO_PORT = 1,
  MBST_ELEMENT_TCAM = 2,
  MBST_ELEMENT_BIT_WALK = 3
};

/* operation: [1:0] action, [2] data inverted, [4:3] plane or search outcome */
#define MBST_OP_ACTION(op)     ((op) & 0x3u)
#define MBST_OP_INVERT         (1u << 2)
#define MBST_OP_MODE(op)       (((op) >> 3) & 0x3u)

enum mbst_op_action {
  MBST_ACTION_WRITE = 0,
  MBST_ACTION_READ = 1,
  MBST_ACTION_SEARCH = 2
};

enum mbst_plane {
  MBST_PLANE_DATA = 0,
  MBST_PLANE_MASK = 1
};

enum mbst_search_outcome {
  MBST_OUTCOME_MISS = 0,
  MBST_OUTCOME_HIT_MULTI = 1,
  MBST_OUTCOME_HIT_SINGLE = 2,
  MBST_OUTCOME_HIT_MULTI_BELOW = 3
};

/* an operation from its action, inversion and plane or outcome */
#define MBST_OP(action, invert, mode) \
  (((uint32_t)(action) & 0x3u) | ((invert) ? MBST_OP_INVERT : 0u) | \
   (((uint32_t)(mode) & 0x3u) << 3))

/* an instruction from its element, order, flags and the operations placed with MBST_INSTR_PUT_OP */
#define MBST_INSTR(element, down, solid, end, last_op) \
  ((((uint64_t)(element) & 0x3u) << MBST_INSTR_ELEMENT_SHIFT) | \
   ((down) ? MBST_INSTR_DOWN : 0ull) | ((solid) ? MBST_INSTR_SOLID : 0ull) | \
   ((end) ? MBST_INSTR_END : 0ull) | \
   (((uint64_t)(last_op) & 0x7u) << MBST_INSTR_LAST_OP_SHIFT))
#define MBST_INSTR_PUT_OP(i, op) (((uint64_t)(op) & 0x1Fu) << MBST_INSTR_OP_SHIFT(i))

/* flash header and seed blocks, byte offsets */
#define MBST_HEADER_SEED_COUNT_OFFSET  20u
#define MBST_SEED_DEPTH                512u
#define MBST_SEEDS_PER_BLOCK           3u
#define MBST_SEED_BLOCK_COUNT_OFFSET   2u
#define MBST_SEED_BLOCK_SEED_OFFSET(s) (4u + 8u * (s))
#define MBST_SEED_BLOCKS(seeds) \
  (((uint32_t)(seeds) + MBST_SEEDS_PER_BLOCK - 1u) / MBST_SEEDS_PER_BLOCK)

/* descriptor flags, in the 32-bit payload word that holds bits 31:0 */
#define MBST_DESC_KIND(w)               ((w) & 0x3u)
#define MBST_DESC_TARGET(w)             (((w) >> 2) & 0xFu)
#define MBST_DESC_OFFLINE               (1u << 6)
#define MBST_DESC_ONLINE                (1u << 7)
#define MBST_DESC_RETRY                 (1u << 8)
#define MBST_DESC_DUMP                  (1u << 9)

/* descriptor seed fields, in the 32-bit payload word that holds bits 63:32 */
#define MBST_DESC_SEED_WORD             1u
#define MBST_DESC_SEED_BASE_SHIFT       8u
#define MBST_DESC_SEED_BASE_MASK        (0x1FFu << MBST_DESC_SEED_BASE_SHIFT)
#define MBST_DESC_SEED_COUNT_SHIFT      17u
#define MBST_DESC_SEED_COUNT_MASK       (0x3FFu << MBST_DESC_SEED_COUNT_SHIFT)
#define MBST_DESC_SEED_PERIOD_LOG_SHIFT 27u
#define MBST_DESC_SEED_PERIOD_LOG_MASK  (0xFu << MBST_DESC_SEED_PERIOD_LOG_SHIFT)
#define MBST_DESC_SEED_RESERVED         (1u << 31)
#define MBST_DESC_SEED_FIELDS           0xFFFFFF00u
#define MBST_MAX_SEED_PERIOD_LOG        8u

#define MBST_DESC_SEED_BASE(w) \
  (((w) & MBST_DESC_SEED_BASE_MASK) >> MBST_DESC_SEED_BASE_SHIFT)
#define MBST_DESC_SEED_COUNT(w) \
  (((w) & MBST_DESC_SEED_COUNT_MASK) >> MBST_DESC_SEED_COUNT_SHIFT)
#define MBST_DESC_SEED_PERIOD_LOG(w) \
  (((w) & MBST_DESC_SEED_PERIOD_LOG_MASK) >> MBST_DESC_SEED_PERIOD_LOG_SHIFT)
#define MBST_DESC_SEED_VALUE(base, count, period_log) \
  ((((uint32_t)(base) << MBST_DESC_SEED_BASE_SHIFT) & MBST_DESC_SEED_BASE_MASK) | \
   (((uint32_t)(count) << MBST_DESC_SEED_COUNT_SHIFT) & MBST_DESC_SEED_COUNT_MASK) | \
   (((uint32_t)(period_log) << MBST_DESC_SEED_PERIOD_LOG_SHIFT) & MBST_DESC_SEED_PERIOD_LOG_MASK))

/* LBIST descriptor, the 32-bit payload word that holds bits 191:160 */
#define MBST_LBIST_CAPTURE_WORD        5u
#define MBST_LBIST_AT_SPEED            (1u << 16)
#define MBST_LBIST_CAPTURE_FIRST(w)    (((w) >> 17) & 0x7u)
#define MBST_LBIST_CAPTURE_USED(w)     ((((w) >> 20) & 0x3u) + 1u)
#define MBST_LBIST_CAPTURE_VALUE(first, used) \
  ((((uint32_t)(first) & 0x7u) << 17) | ((((uint32_t)(used) - 1u) & 0x3u) << 20))

/* result record, word n of RQ_DATA */
struct mbst_record {
  uint32_t word[4];
};

#define MBST_REC_ENTRY(r)    ((r)->word[0] & 0x7Fu)
#define MBST_REC_KIND(r)     (((r)->word[0] >> 7) & 0x3u)
#define MBST_REC_TARGET(r)   (((r)->word[0] >> 9) & 0xFu)
#define MBST_REC_STATUS(r)   (((r)->word[0] >> 13) & 0x7u)
#define MBST_REC_RUNS(r)     (((r)->word[0] >> 16) & 0x3u)
#define MBST_REC_ONLINE(r)   (((r)->word[0] >> 22) & 0x1u)

/* cause bits 3 to 0 at record bits 21:18, bit 4 at record bit 23 */
#define MBST_REC_CAUSE_LOW(r)  (((r)->word[0] >> 18) & 0xFu)
#define MBST_REC_CAUSE_HIGH(r) (((r)->word[0] >> 23) & 0x1u)
#define MBST_REC_CAUSE(r)      ((MBST_REC_CAUSE_HIGH(r) << 4) | MBST_REC_CAUSE_LOW(r))

enum mbst_kind {
  MBST_KIND_LBIST = 0,
  MBST_KIND_MBIST = 1,
  MBST_KIND_TRIM = 2,
  MBST_KIND_TRACE = 3
};

enum mbst_status {
  MBST_STATUS_PASS = 0,
  MBST_STATUS_RETRIED = 1,
  MBST_STATUS_FAIL = 2,
  MBST_STATUS_TIMEOUT = 3,
  MBST_STATUS_SKIPPED = 4
};

enum mbst_cause {
  MBST_CAUSE_NONE = 0,
  MBST_CAUSE_MISMATCH = 1,
  MBST_CAUSE_WATCHDOG = 2,
  MBST_CAUSE_LOCK_LOSS = 3,
  MBST_CAUSE_LOCK_TIMEOUT = 4,
  MBST_CAUSE_QUIESCE_TIMEOUT = 5,
  MBST_CAUSE_QUIESCE_LOSS = 6,
  MBST_CAUSE_TARGET_TIMED_OUT = 7,
  MBST_CAUSE_OVER_BUDGET = 8,
  MBST_CAUSE_UNREPAIRABLE = 9,
  MBST_CAUSE_TOLERANCE = 10,
  MBST_CAUSE_INVALID_WINDOW = 11,
  MBST_CAUSE_LIMIT = 12,
  MBST_CAUSE_CLKSEL_TIMEOUT = 13,
  MBST_CAUSE_CAPTURE_TIMEOUT = 14,
  MBST_CAUSE_CAPTURE_STUCK = 15,
  MBST_CAUSE_CLASS_ELEMENT = 16
};

/* LBIST detail */
#define MBST_REC_LBIST_MISR(r) \
  (((uint64_t)(r)->word[2] << 32) | (r)->word[1])
#define MBST_REC_LBIST_INTERVAL(r) ((r)->word[3] & 0xFFFFFFu)
#define MBST_REC_LBIST_DUMP_STATUS(r) (((r)->word[3] >> 24) & 0x7u)
#define MBST_REC_LBIST_DUMP_SEQ(r)    (((r)->word[3] >> 27) & 0x1Fu)

/* MBIST detail */
#define MBST_REC_MBIST_MACRO(r)     ((r)->word[1] & 0xFu)
#define MBST_REC_MBIST_ADDRESS(r)   (((r)->word[1] >> 4) & 0xFFFu)
#define MBST_REC_MBIST_LOW_BIT(r)   (((r)->word[1] >> 16) & 0xFFu)
#define MBST_REC_MBIST_FAIL_BITS(r) (((r)->word[1] >> 24) & 0xFFu)
#define MBST_REC_MBIST_REPAIR(r)    ((r)->word[2] & 0x3u)
#define MBST_REC_MBIST_OVERFLOW(r)  (((r)->word[2] >> 2) & 0x1u)
#define MBST_REC_MBIST_SEARCH(r)    (((r)->word[2] >> 3) & 0x1u)

/* failing search: searched address or key bit in MBST_REC_MBIST_ADDRESS */
#define MBST_REC_MBIST_HIT(r)       (((r)->word[1] >> 16) & 0x1u)
#define MBST_REC_MBIST_MULTI_HIT(r) (((r)->word[1] >> 17) & 0x1u)
#define MBST_REC_MBIST_INDEX(r)     (((r)->word[1] >> 18) & 0xFFFu)

enum mbst_repair_outcome {
  MBST_REPAIR_NONE = 0,
  MBST_REPAIR_REPAIRED = 1,
  MBST_REPAIR_UNREPAIRABLE = 2,
  MBST_REPAIR_NOT_APPLIED = 3
};

/* trim and trace detail */
#define MBST_REC_OSC_COARSE(r)  ((r)->word[1] & 0x1Fu)
#define MBST_REC_OSC_FINE(r)    (((r)->word[1] >> 5) & 0x7Fu)
#define MBST_REC_OSC_TEMP(r)    (((r)->word[1] >> 12) & 0xFu)
#define MBST_REC_OSC_COUNT(r) \
  ((((r)->word[1] >> 16) | ((r)->word[2] << 16)) & 0xFFFFFu)
#define MBST_REC_OSC_WINDOWS(r) (((r)->word[2] >> 4) & 0xFFu)

/* JTAG instructions */
#define MBST_JTAG_IR_LENGTH      5u
#define MBST_JTAG_IR_CAPTURE     0x01u
#define MBST_JTAG_IDCODE_DEFAULT 0x14D42001u

enum mbst_jtag_instruction {
  MBST_JTAG_IDCODE = 0x01,
  MBST_JTAG_DBG_CTRL = 0x08,
  MBST_JTAG_DBG_ACCESS = 0x09,
  MBST_JTAG_BYPASS = 0x1F
};

/* data register lengths */
#define MBST_JTAG_IDCODE_LENGTH     32u
#define MBST_JTAG_DBG_CTRL_LENGTH   32u
#define MBST_JTAG_DBG_ACCESS_LENGTH 46u
#define MBST_JTAG_BYPASS_LENGTH     1u

/* DBG_CTRL */
#define MBST_DBG_VERSION               1u
#define MBST_DBG_CTRL_VERSION(v)       ((v) & 0xFu)
#define MBST_DBG_CTRL_ACCESS_LENGTH(v) (((v) >> 4) & 0xFFu)
#define MBST_DBG_CTRL_BUSY             (1u << 16)
#define MBST_DBG_CTRL_OUTSTANDING      (1u << 17)
#define MBST_DBG_CTRL_CLEAR_BUSY       (1u << 31)

/* DBG_ACCESS, shifted in as operation, byte address and write data */
#define MBST_DBG_OP_SHIFT      0u
#define MBST_DBG_OP_MASK       0x3u
#define MBST_DBG_ADDR_SHIFT    2u
#define MBST_DBG_ADDR_MASK     0xFFFu
#define MBST_DBG_STATUS_SHIFT  2u
#define MBST_DBG_STATUS_MASK   0x7u
#define MBST_DBG_DATA_SHIFT    14u
#define MBST_DBG_DATA_MASK     0xFFFFFFFFu

#define MBST_DBG_ACCESS_VALUE(op, address, data) \
  ((((uint64_t)(op) & MBST_DBG_OP_MASK) << MBST_DBG_OP_SHIFT) | \
   (((uint64_t)(address) & MBST_DBG_ADDR_MASK) << MBST_DBG_ADDR_SHIFT) | \
   (((uint64_t)(data) & MBST_DBG_DATA_MASK) << MBST_DBG_DATA_SHIFT))
#define MBST_DBG_ACCESS_STATUS(v) \
  ((uint32_t)(((uint64_t)(v) >> MBST_DBG_STATUS_SHIFT) & MBST_DBG_STATUS_MASK))
#define MBST_DBG_ACCESS_DATA(v) \
  ((uint32_t)(((uint64_t)(v) >> MBST_DBG_DATA_SHIFT) & MBST_DBG_DATA_MASK))

/* rising TCK edges in Run-Test/Idle between the update and the capture of an access */
#define MBST_DBG_IDLE_EDGES    4u

enum mbst_dbg_op {
  MBST_DBG_OP_NONE = 0,
  MBST_DBG_OP_READ = 1,
  MBST_DBG_OP_WRITE = 2
};

enum mbst_dbg_status {
  MBST_DBG_STATUS_NONE = 0,
  MBST_DBG_STATUS_DONE = 1,
  MBST_DBG_STATUS_ERROR = 2,
  MBST_DBG_STATUS_BUSY = 3,
  MBST_DBG_STATUS_DISABLED = 4,
  MBST_DBG_STATUS_RESET = 5
};

#endif
