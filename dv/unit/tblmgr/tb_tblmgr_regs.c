#include <stdint.h>

#include "../../../include/pna_regs.h"

/* Verilator builds this file as C++, while the import uses the C name */
#ifdef __cplusplus
extern "C" unsigned tb_pna_pack(int kind, unsigned tag, const unsigned *f,
                                const unsigned *children, unsigned *w);
#endif

/* Field order per kind follows the testbench's tb_cmd fields */
unsigned tb_pna_pack(int kind, unsigned tag, const unsigned *f, const unsigned *children,
                     unsigned *w)
{
  uint32_t buf[PNA_LEN_MAX];
  unsigned n = 0;
  unsigned i;
  uint64_t prefix = ((uint64_t)f[0] << 32) | f[1];

  switch (kind) {
  case 1:
    n = pna_cmd_sid_add(buf, (uint16_t)tag, prefix, f[2], f[3], f[4]);
    break;
  case 2:
    n = pna_cmd_sid_del(buf, (uint16_t)tag, prefix, f[2]);
    break;
  case 3:
    n = pna_cmd_acl_add(buf, (uint16_t)tag, f[0], f[1], ((uint64_t)f[2] << 32) | f[3], f[4], f[5],
                        f[6], f[7], f[8]);
    break;
  case 4:
    n = pna_cmd_acl_del(buf, (uint16_t)tag, f[0]);
    break;
  case 5: {
    struct pna_queue_cfg q;
    q.qid = (uint8_t)f[0];
    q.fanin = (uint8_t)f[1];
    q.slots = (uint16_t)f[2];
    q.lines = (uint8_t)f[3];
    q.op = (uint8_t)f[4];
    q.type = (uint8_t)f[5];
    q.sat = (uint8_t)f[6];
    q.epoch = (uint16_t)f[7];
    q.dest = (uint8_t)f[8];
    q.credit_batch = (uint8_t)f[9];
    q.up_credits = (uint16_t)f[10];
    q.line_base = (uint16_t)f[11];
    q.ctx_base = (uint16_t)f[12];
    q.guard_base = (uint16_t)f[13];
    q.ret_base = (uint16_t)f[14];
    q.local_gid = (uint8_t)f[15];
    q.up_prefix = ((uint64_t)f[16] << 32) | f[17];
    q.up_plen = (uint8_t)f[18];
    n = pna_cmd_queue_open(buf, (uint16_t)tag, &q);
    break;
  }
  case 6:
    n = pna_cmd_queue_close(buf, (uint16_t)tag, f[0]);
    break;
  case 7:
    n = pna_cmd_queue_replay(buf, (uint16_t)tag, f[0], (uint16_t)f[1]);
    break;
  case 8: {
    struct pna_sid sids[64];
    for (i = 0; i < f[2] && i < 64; i++) {
      sids[i].w[0] = children[4 * i];
      sids[i].w[1] = children[4 * i + 1];
      sids[i].w[2] = children[4 * i + 2];
      sids[i].w[3] = children[4 * i + 3];
    }
    n = pna_cmd_group_set(buf, (uint16_t)tag, f[0], f[1], f[2], sids);
    break;
  }
  case 9:
    n = pna_cmd_commit(buf, (uint16_t)tag);
    break;
  case 10:
    n = pna_cmd_stat_read(buf, (uint16_t)tag, f[0], f[1], f[2]);
    break;
  default:
    return 0;
  }
  for (i = 0; i < n; i++) w[i] = buf[i];
  return n;
}
