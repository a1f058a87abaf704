// Types and sizes shared by the sub-modules of the queue state and decision unit.
package pna_ctx_pkg;

  import pna_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  // Lookups between issue and decision. With one lookup every two cycles and the SID result at
  // most 15 cycles after issue, at most 8 are in flight; the rest is margin.
  localparam int unsigned MaxLookups = 12;
  localparam int unsigned LookupCntW = 8;  // wrapping lookup and decision counters

  // Producer-context writes kept for forwarding. A record can miss one write per lookup ahead of it
  // plus one write held back by a read, so this equals MaxLookups.
  localparam int unsigned HistDepth = MaxLookups;

  localparam int unsigned InFlightW = 10;  // decided contributions not yet out of the accumulator

  // ---------------------------------------------------------------------------
  // TYPES
  // ---------------------------------------------------------------------------
  // Producer context word in SRAM
  typedef struct packed {
    logic [SeqW-1:0]  seq;   // expected sequence number
    logic [SlotW-1:0] slot;  // slot pointer
  } pna_ctx_word_t;

  // Producer context with the slot's pool line and guard entry
  typedef struct packed {
    logic [SeqW-1:0]   seq;
    logic [SlotW-1:0]  slot;
    logic [LineW-1:0]  line;
    logic [GuardW-1:0] guard;
  } pna_ctx_ptr_t;

  // Speculative read of one lookup, waiting for its header checks and SID result
  typedef struct packed {
    logic [QidW-1:0]   qid;         // argument bits 63:56, also the group id
    logic              qid_ok;      // qid below NumQueues
    logic              pid_ok;      // pid below the queue fanin
    logic              epoch_ok;    // SRH Tag equals the queue epoch
    logic              dest_up;
    logic              sa_ok;       // source inside the queue up prefix
    logic [SeqW-1:0]   seq;
    logic              ver;
    logic [FaninW-1:0] fanin;
    logic [SlotsW-1:0] slots;
    logic [LinesW-1:0] lines;
    pna_op_e           op;
    pna_type_e         typ;
    logic              sat;
    logic [LineW-1:0]  line_base;
    logic [GuardW-1:0] guard_base;
    logic [CtxW-1:0]   ctx_addr;
    pna_ctx_ptr_t      ptr;         // producer context as read from SRAM
  } pna_ctx_rec_t;

  // Header checks as kept until the decision
  typedef struct packed {
    logic            malformed;
    logic            da_match;
    logic            sl_zero;
    logic            repl_long;  // stated frame length above the replica limit
    logic [LenW-1:0] pay_bytes;
  } pna_ctx_hdr_t;

  // SID result and ACL verdict of one lookup
  typedef struct packed {
    pna_lpm_res_t lpm;
    logic         acl_pass;  // a live rule matches and the first match permits
  } pna_ctx_res_t;

  // Queue flags seen by the decision
  typedef struct packed {
    logic open;
    logic latched;
    logic draining;
  } pna_qflags_t;

  localparam int unsigned ReplMaxBytes = 32768;

  /* verilator lint_on UNUSEDPARAM */

endpackage
