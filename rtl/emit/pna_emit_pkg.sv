// Types and sizes shared by the sub-modules of the output stage.
package pna_emit_pkg;

  import pna_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  localparam int unsigned BufIdxW = 6;  // emit buffer line index 0 to 34
  localparam int unsigned BufRamLines = AggMaxLines - 1;  // header line 0 is held in flops
  localparam int unsigned BufRamAddrW = 6;
  localparam int unsigned RelSeqW = 6;  // completing contributions between release and length verdict
  localparam int unsigned SeqMaxPending = 32;
  localparam int unsigned ReadyW = SlotsW;  // complete slots waiting in the pool, 0 to 256
  localparam int unsigned ResvLinesW = 6;
  localparam int unsigned AccFwdMaxLat = 6;  // accumulator beat to forwarded line, at most
  localparam int unsigned VerdictAgeW = 3;
  localparam int unsigned HdrRotW = 3;  // header length H = 62 + 8 * hdr ext len, so H mod 64 = 8 * rot + 6

  // Frame bytes of the rewritten fields
  localparam int unsigned DaOffset = 38;
  localparam int unsigned SidBytes = 16;
  localparam int unsigned HdrExtLenOffset = 55;
  localparam int unsigned SegLeftOffset = 57;
  localparam int unsigned SegListOffset = 62;
  localparam int unsigned MaxSegLeft = 7;

  // Credit packet
  localparam int unsigned CreditPacketBytes = 94;
  localparam int unsigned CreditPacketPayloadLen = 40;  // SRH of 24 bytes and a 16-byte record
  localparam int unsigned CreditPacketHdrExtLen = 2;

  // ---------------------------------------------------------------------------
  // TYPES
  // ---------------------------------------------------------------------------
  // Aggregate handed from the scheduler to the emit buffer
  typedef struct packed {
    logic cut;  // cut-through from the forwarded lines, else read back from the pool
    logic [QidW-1:0] qid;
    logic [SlotW-1:0] slot;
    pna_dest_e dest;
    logic [GidW-1:0] gid;
    logic [LinesW-1:0] lines;
    logic [SlotsW-1:0] slots;
    logic [LineW-1:0] line_base;
    logic [RelSeqW-1:0] seq;  // release number, matched against length verdicts
    logic len_known;  // cut-through: verdict already in
    logic len_old;  // and it came a cycle before the claim
    logic len_ok;
  } pna_emit_claim_t;

  // Beat in the m_axis register, with the version tag of a pass-through frame that retires there
  typedef struct packed {
    pna_beat_t beat;
    logic retire;  // last beat of a looked-up pass-through frame
    logic ver;
    logic agg_last;  // last beat of an aggregate
  } pna_emit_out_t;

  // Output sources, in priority order
  typedef enum logic [1:0] {
    SrcCredit = 2'd0,
    SrcAgg    = 2'd1,
    SrcRepl   = 2'd2,
    SrcPass   = 2'd3
  } pna_emit_src_e;

  /* verilator lint_on UNUSEDPARAM */

endpackage
