// Types shared by the sub-modules of pna_credit.
package pna_credit_pkg;

  import pna_pkg::*;

  // Batches granted and not yet sent; at most slots / credit_batch plus the one in service
  localparam int unsigned JobsW = SlotsW;

  // Per-queue word of the configuration memory
  typedef struct packed {
    logic [EpochW-1:0] epoch;
    logic [FaninW-1:0] fanin;
    logic [ChildW-1:0] ret_base;
  } pna_credit_cfg_t;

  localparam int unsigned CfgW = $bits(pna_credit_cfg_t);

  // Credit record waiting for its check
  typedef struct packed {
    logic [QidW-1:0]   qid;
    logic [15:0]       rec_qid;
    logic [EpochW-1:0] rec_epoch;
    logic [31:0]       rec_count;
    logic              tag_ok;
  } pna_credit_rec_t;

  localparam int unsigned RecW = $bits(pna_credit_rec_t);

  // Signed record count after the takes that precede it, -3 to 65535
  localparam int unsigned CountSW = CreditW + 2;

  // Per-queue words of the grant memories: the static one is written at open and replay, the
  // counts by the update pipeline
  typedef struct packed {
    logic [CbatchW-1:0] batch;
    logic [SlotsW-1:0]  slots;
  } pna_credit_gcfg_t;

  typedef struct packed {
    logic [CbatchW-1:0] pend;
    logic [CreditW-1:0] g;
    logic [JobsW-1:0]   jobs;
  } pna_credit_gcnt_t;

  localparam int unsigned GcfgW = $bits(pna_credit_gcfg_t);
  localparam int unsigned GcntW = $bits(pna_credit_gcnt_t);

endpackage
