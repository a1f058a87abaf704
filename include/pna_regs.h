#ifndef PNA_REGS_H
#define PNA_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS (bytes) */
#define PNA_REG_ID          0x000u
#define PNA_REG_PARAM       0x004u
#define PNA_REG_STATUS      0x008u
#define PNA_REG_CMD_FIFO    0x00Cu
#define PNA_REG_CMD_SPACE   0x010u
#define PNA_REG_RES_HDR     0x014u
#define PNA_REG_RES_DATA0   0x018u
#define PNA_REG_RES_DATA1   0x01Cu
#define PNA_REG_RES_COUNT   0x020u
#define PNA_REG_IRQ_STATUS  0x024u
#define PNA_REG_IRQ_ENABLE  0x028u
#define PNA_REG_VERSION     0x02Cu
#define PNA_REG_SRC_ADDR0   0x030u /* bits 127:96 */
#define PNA_REG_SRC_ADDR1   0x034u
#define PNA_REG_SRC_ADDR2   0x038u
#define PNA_REG_SRC_ADDR3   0x03Cu /* bits 31:0 */
#define PNA_REG_ETH_DST_HI  0x040u /* MAC bits 47:16 */
#define PNA_REG_ETH_DST_LO  0x044u /* MAC bits 15:0 */
#define PNA_REG_ETH_SRC_HI  0x048u
#define PNA_REG_ETH_SRC_LO  0x04Cu
#define PNA_REG_HOP_LIMIT   0x050u
#define PNA_REG_SCRATCH     0x054u

#define PNA_ID_VALUE        0x504E4110u  /* "PNA", release 1.0 */
#define PNA_ID_MAJOR(id)    (((id) >> 4) & 0xFu)
#define PNA_ID_MINOR(id)    ((id) & 0xFu)
#define PNA_CMD_FIFO_WORDS  512u
#define PNA_RES_FIFO_ENTRIES 32u

/* PARAM */
#define PNA_PARAM_NUM_QUEUES(v)     ((v) & 0x1FFu)
#define PNA_PARAM_LOG2_POOL_LINES(v) (((v) >> 9) & 0xFu)
#define PNA_PARAM_MAX_FANIN(v)      (((v) >> 13) & 0x7Fu)

/* STATUS */
#define PNA_STATUS_INIT_BUSY    (1u << 0)
#define PNA_STATUS_COMMIT_BUSY  (1u << 1)
#define PNA_STATUS_RESULT_VALID (1u << 2)
#define PNA_STATUS_CMD_FULL     (1u << 3)

/* RES_HDR, read pops the head of the result FIFO */
#define PNA_RES_HDR_VALID       (1u << 31)
#define PNA_RES_HDR_OPCODE(v)   (((v) >> 24) & 0xFu)
#define PNA_RES_HDR_STATUS(v)   (((v) >> 16) & 0xFFu)
#define PNA_RES_HDR_TAG(v)      ((v) & 0xFFFFu)

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define PNA_IRQ_RESULT          (1u << 0)
#define PNA_IRQ_REJECT          (1u << 1)
#define PNA_IRQ_CMD_OVERFLOW    (1u << 2)
#define PNA_IRQ_LATCH           (1u << 3)
#define PNA_IRQ_INIT_DONE       (1u << 4)
#define PNA_IRQ_ALL             0x1Fu

/* COMMAND OPCODES */
#define PNA_OPC_SID_ADD         0x1u
#define PNA_OPC_SID_DEL         0x2u
#define PNA_OPC_ACL_ADD         0x3u
#define PNA_OPC_ACL_DEL         0x4u
#define PNA_OPC_QUEUE_OPEN      0x5u
#define PNA_OPC_QUEUE_CLOSE     0x6u
#define PNA_OPC_QUEUE_REPLAY    0x7u
#define PNA_OPC_GROUP_SET       0x8u
#define PNA_OPC_COMMIT          0x9u
#define PNA_OPC_STAT_READ       0xAu

/* Descriptor lengths in words, header included */
#define PNA_LEN_SID_ADD         5u
#define PNA_LEN_SID_DEL         4u
#define PNA_LEN_ACL_ADD         5u
#define PNA_LEN_ACL_DEL         2u
#define PNA_LEN_QUEUE_OPEN      10u
#define PNA_LEN_QUEUE_CLOSE     2u
#define PNA_LEN_QUEUE_REPLAY    2u
#define PNA_LEN_GROUP_SET(n)    (2u + 4u * (n))
#define PNA_LEN_COMMIT          1u
#define PNA_LEN_STAT_READ       2u
#define PNA_LEN_MAX             PNA_LEN_GROUP_SET(64u)

/* RESULT STATUSES */
#define PNA_ST_OK               0x00u
#define PNA_ST_BAD_OPCODE       0x01u
#define PNA_ST_BAD_LENGTH       0x02u
#define PNA_ST_BAD_PARAM        0x03u
#define PNA_ST_TABLE_FULL       0x04u
#define PNA_ST_DUPLICATE        0x05u
#define PNA_ST_NOT_FOUND        0x06u
#define PNA_ST_BAD_ARG          0x07u
#define PNA_ST_QUEUE_BUSY       0x08u
#define PNA_ST_QUEUE_CLOSED     0x09u
#define PNA_ST_INDEX_BUSY       0x0Au

/* SID BEHAVIORS AND ARGUMENT LAYOUTS (field widths from ARG bit 63 down) */
#define PNA_BEHAV_REDUCE        0u
#define PNA_BEHAV_REPLICATE     1u
#define PNA_BEHAV_CREDIT        2u
#define PNA_BEHAV_LOCATOR       3u

#define PNA_ARG_LAYOUT(a, b, c, d) \
  ((uint32_t)(a) | ((uint32_t)(b) << 8) | ((uint32_t)(c) << 16) | ((uint32_t)(d) << 24))
#define PNA_ARG_REDUCE          PNA_ARG_LAYOUT(8, 6, 16, 0) /* qid, pid, seq */
#define PNA_ARG_REPLICATE       PNA_ARG_LAYOUT(8, 0, 0, 0)  /* gid */
#define PNA_ARG_CREDIT          PNA_ARG_LAYOUT(8, 0, 0, 0)  /* qid */
#define PNA_ARG_LOCATOR         PNA_ARG_LAYOUT(0, 0, 0, 0)

/* QUEUE OPERATIONS, LANE TYPES AND DESTINATIONS */
#define PNA_OP_SUM              0u
#define PNA_OP_MIN              1u
#define PNA_OP_MAX              2u
#define PNA_OP_AND              3u
#define PNA_OP_OR               4u
#define PNA_OP_XOR              5u

#define PNA_TYPE_S32            0u
#define PNA_TYPE_U32            1u
#define PNA_TYPE_S16            2u
#define PNA_TYPE_U16            3u

#define PNA_DEST_SINK           0u
#define PNA_DEST_UP             1u
#define PNA_DEST_LOCAL          2u

/* COUNTER IDS; per-queue counters exist for the ids marked Q */
#define PNA_CNT_FRAMES_IN       0u
#define PNA_CNT_LOCAL_AGG       1u  /* Q */
#define PNA_CNT_PASS_THROUGH    2u
#define PNA_CNT_CONTRIB_OK      3u  /* Q */
#define PNA_CNT_AGG_SENT        4u  /* Q */
#define PNA_CNT_REPLICA_SENT    5u
#define PNA_CNT_CREDIT_SENT     6u  /* Q */
#define PNA_CNT_CREDIT_IN       7u  /* Q */
#define PNA_CNT_ERR_MALFORMED   8u
#define PNA_CNT_ERR_UNMATCHED   9u
#define PNA_CNT_ERR_ACL_DENY    10u /* Q */
#define PNA_CNT_ERR_INACTIVE    11u /* Q */
#define PNA_CNT_ERR_STALE       12u /* Q */
#define PNA_CNT_ERR_LENGTH      13u /* Q */
#define PNA_CNT_ERR_SEQ         14u /* Q */
#define PNA_CNT_ERR_NO_CREDIT   15u /* Q */
#define PNA_CNT_REPL_FRAMES     16u
#define PNA_CNT_AGG_DROPPED     17u /* Q */
#define PNA_NUM_CNT             18u
#define PNA_CNT_BITS            48u /* counters wrap to 0, stat_read data bits 47:0 */
#define PNA_CNT_QUEUE_MASK      0x2FCDAu

/* A SID or prefix as four big-endian words, w[0] holding address bits 127:96 */
struct pna_sid {
  uint32_t w[4];
};

/* Queue descriptor of queue_open */
struct pna_queue_cfg {
  uint8_t qid;
  uint8_t fanin;          /* 1 to MaxFanin */
  uint16_t slots;         /* 2 to 256 */
  uint8_t lines;          /* payload bytes / 64, 1 to 32 */
  uint8_t op;             /* PNA_OP_* */
  uint8_t type;           /* PNA_TYPE_* */
  uint8_t sat;            /* saturating sum, PNA_OP_SUM only */
  uint16_t epoch;
  uint8_t dest;           /* PNA_DEST_* */
  uint8_t credit_batch;   /* 1 to slots / 2 */
  uint16_t up_credits;
  uint16_t line_base;     /* pool line, multiple of 4 */
  uint16_t ctx_base;      /* producer context of producer 0 */
  uint16_t guard_base;    /* guard entry, signed saturating types */
  uint16_t ret_base;      /* child entry of producer 0's return SID */
  uint8_t local_gid;
  uint64_t up_prefix;     /* parent source prefix, address bits 127:64 */
  uint8_t up_plen;
};

/* DESCRIPTOR PACKING: each helper fills w[] and returns the number of words */
static inline uint32_t pna_cmd_header(uint32_t opcode, uint32_t length, uint16_t tag)
{
  return ((opcode & 0xFu) << 28) | ((length & 0xFFFu) << 16) | tag;
}

static inline unsigned pna_cmd_sid_add(uint32_t *w, uint16_t tag, uint64_t prefix,
                                       unsigned plen, unsigned behav, uint32_t arg_layout)
{
  w[0] = pna_cmd_header(PNA_OPC_SID_ADD, PNA_LEN_SID_ADD, tag);
  w[1] = (uint32_t)(prefix >> 32);
  w[2] = (uint32_t)prefix;
  w[3] = (plen & 0x7Fu) | ((behav & 0x3u) << 8);
  w[4] = arg_layout;
  return PNA_LEN_SID_ADD;
}

static inline unsigned pna_cmd_sid_del(uint32_t *w, uint16_t tag, uint64_t prefix, unsigned plen)
{
  w[0] = pna_cmd_header(PNA_OPC_SID_DEL, PNA_LEN_SID_DEL, tag);
  w[1] = (uint32_t)(prefix >> 32);
  w[2] = (uint32_t)prefix;
  w[3] = plen & 0x7Fu;
  return PNA_LEN_SID_DEL;
}

static inline unsigned pna_cmd_acl_add(uint32_t *w, uint16_t tag, unsigned rule, unsigned permit,
                                       uint64_t src_prefix, unsigned src_plen, unsigned qid_low,
                                       unsigned qid_high, unsigned pid_low, unsigned pid_high)
{
  w[0] = pna_cmd_header(PNA_OPC_ACL_ADD, PNA_LEN_ACL_ADD, tag);
  w[1] = (rule & 0xFFu) | ((permit & 0x1u) << 8) | ((src_plen & 0x7Fu) << 16);
  w[2] = (uint32_t)(src_prefix >> 32);
  w[3] = (uint32_t)src_prefix;
  w[4] = (qid_low & 0xFFu) | ((qid_high & 0xFFu) << 8) | ((pid_low & 0xFFu) << 16) |
         ((pid_high & 0xFFu) << 24);
  return PNA_LEN_ACL_ADD;
}

static inline unsigned pna_cmd_acl_del(uint32_t *w, uint16_t tag, unsigned rule)
{
  w[0] = pna_cmd_header(PNA_OPC_ACL_DEL, PNA_LEN_ACL_DEL, tag);
  w[1] = rule & 0xFFu;
  return PNA_LEN_ACL_DEL;
}

static inline unsigned pna_cmd_queue_open(uint32_t *w, uint16_t tag,
                                          const struct pna_queue_cfg *q)
{
  w[0] = pna_cmd_header(PNA_OPC_QUEUE_OPEN, PNA_LEN_QUEUE_OPEN, tag);
  w[1] = q->qid | ((uint32_t)(q->fanin & 0x7Fu) << 8) | ((uint32_t)(q->slots & 0x1FFu) << 16);
  w[2] = (q->lines & 0x3Fu) | ((uint32_t)(q->op & 0x7u) << 8) | ((uint32_t)(q->type & 0x3u) << 12) |
         ((uint32_t)(q->sat & 0x1u) << 14) | ((uint32_t)q->epoch << 16);
  w[3] = (q->dest & 0x3u) | ((uint32_t)q->credit_batch << 8) | ((uint32_t)q->up_credits << 16);
  w[4] = (q->line_base & 0xFFFu) | ((uint32_t)(q->ctx_base & 0xFFFu) << 16);
  w[5] = (q->guard_base & 0x3FFu) | ((uint32_t)(q->ret_base & 0x7FFu) << 16);
  w[6] = q->local_gid;
  w[7] = (uint32_t)(q->up_prefix >> 32);
  w[8] = (uint32_t)q->up_prefix;
  w[9] = q->up_plen & 0x7Fu;
  return PNA_LEN_QUEUE_OPEN;
}

static inline unsigned pna_cmd_queue_close(uint32_t *w, uint16_t tag, unsigned qid)
{
  w[0] = pna_cmd_header(PNA_OPC_QUEUE_CLOSE, PNA_LEN_QUEUE_CLOSE, tag);
  w[1] = qid & 0xFFu;
  return PNA_LEN_QUEUE_CLOSE;
}

static inline unsigned pna_cmd_queue_replay(uint32_t *w, uint16_t tag, unsigned qid,
                                            uint16_t epoch)
{
  w[0] = pna_cmd_header(PNA_OPC_QUEUE_REPLAY, PNA_LEN_QUEUE_REPLAY, tag);
  w[1] = (qid & 0xFFu) | ((uint32_t)epoch << 16);
  return PNA_LEN_QUEUE_REPLAY;
}

/* w[] must hold PNA_LEN_GROUP_SET(count) words */
static inline unsigned pna_cmd_group_set(uint32_t *w, uint16_t tag, unsigned gid, unsigned base,
                                         unsigned count, const struct pna_sid *children)
{
  unsigned i;
  w[0] = pna_cmd_header(PNA_OPC_GROUP_SET, PNA_LEN_GROUP_SET(count), tag);
  w[1] = (gid & 0xFFu) | ((count & 0x7Fu) << 8) | ((base & 0x7FFu) << 16);
  for (i = 0; i < count; i++) {
    w[2 + 4 * i] = children[i].w[0];
    w[3 + 4 * i] = children[i].w[1];
    w[4 + 4 * i] = children[i].w[2];
    w[5 + 4 * i] = children[i].w[3];
  }
  return PNA_LEN_GROUP_SET(count);
}

static inline unsigned pna_cmd_commit(uint32_t *w, uint16_t tag)
{
  w[0] = pna_cmd_header(PNA_OPC_COMMIT, PNA_LEN_COMMIT, tag);
  return PNA_LEN_COMMIT;
}

/* global = 1 reads the global counter and ignores qid */
static inline unsigned pna_cmd_stat_read(uint32_t *w, uint16_t tag, unsigned qid, unsigned id,
                                         unsigned global)
{
  w[0] = pna_cmd_header(PNA_OPC_STAT_READ, PNA_LEN_STAT_READ, tag);
  w[1] = (qid & 0xFFu) | ((id & 0x1Fu) << 8) | ((global & 0x1u) << 16);
  return PNA_LEN_STAT_READ;
}

#endif /* PNA_REGS_H */
