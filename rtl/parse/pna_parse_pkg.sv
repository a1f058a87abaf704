// Types and sizes shared by the sub-modules of the frame intake.
package pna_parse_pkg;

  import pna_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  // Raw beats in the ingress FIFO. The head waits only for its decision (18 cycles after its
  // first beat), so at full rate about 22 beats are held. Output stalls are absorbed behind the
  // release, in the output buffer, because at full input rate the ingress FIFO never drains
  // again once a wait has filled it.
  localparam int unsigned FifoDepth = 32;
  localparam int unsigned FifoPtrW = $clog2(FifoDepth);
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned OutDepth = 32;  // pass-through and Replicate beats in the output buffer RAM
  localparam int unsigned OutPtrW = $clog2(OutDepth);
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned FrameDepth = 32;  // frames in the frame and decision queues
  localparam int unsigned FrameCountW = $clog2(FrameDepth + 1);
  localparam int unsigned VerdictDepth = FrameDepth + 2;
  localparam int unsigned BeatIdxW = 11;  // beat index in a frame, saturating
  localparam int unsigned RxLenW = BeatIdxW + BeatBytesW;  // received length minus one
  localparam int unsigned StatedW = LenW + 1;  // 54 + IPv6 payload length
  localparam int unsigned SrhBytesW = 12;  // 8 * (hdr ext len + 1)
  localparam int unsigned RelIdxW = 3;  // release beat index, saturating at RelIdxMax
  localparam int unsigned RelIdxMax = 4;
  localparam int unsigned DataIdxW = 7;  // payload beat index, saturating
  localparam int unsigned RecordW = 64;  // credit record fields, bytes 0 to 7

  // ---------------------------------------------------------------------------
  // FRAME OFFSETS (bytes)
  // ---------------------------------------------------------------------------
  localparam int unsigned EtherTypeOffset = 12;
  localparam int unsigned Ip6VerOffset = 14;
  localparam int unsigned PlenOffset = 18;
  localparam int unsigned NextHdrOffset = 20;
  localparam int unsigned SaOffset = 22;
  localparam int unsigned DaOffset = 38;
  localparam int unsigned HelOffset = 55;
  localparam int unsigned RtypeOffset = 56;
  localparam int unsigned SlOffset = 57;
  localparam int unsigned LastEntryOffset = 58;
  localparam int unsigned TagOffset = 60;
  localparam int unsigned SegListOffset = 62;
  localparam int unsigned SegBytes = 16;

  // Largest hdr ext len that keeps H = 62 + 8 * hel within 192 bytes
  localparam int unsigned HelMax = 16;

  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // TYPES
  // ---------------------------------------------------------------------------
  // Ingress FIFO word: raw beat and, with the last beat, the length verdict
  typedef struct packed {
    pna_beat_t beat;
    logic      len_err;
  } pna_parse_word_t;

  // Frame queue entry, written once the first beat is parsed
  typedef struct packed {
    logic                 lkup;          // looked up, a decision follows
    logic                 ver;           // table version stamped at the lookup
    logic [HdrBytesW-1:0] hdr_bytes;     // H
    logic [LenW-1:0]      frame_bytes;   // stated frame length, saturated
    logic [LinesW-1:0]    stated_lines;  // stated payload in lines, saturated
  } pna_parse_frame_t;

  // Decision fields used by the release
  typedef struct packed {
    pna_steer_e        steer;
    logic [QidW-1:0]   qid;
    logic [SlotW-1:0]  slot;
    logic [LineW-1:0]  slot_line;
    logic [GuardW-1:0] guard_line;
    logic [LinesW-1:0] lines;
    logic              first;
    logic              complete;
    pna_op_e           op;
    pna_type_e         typ;
    logic              sat;
    logic [GidW-1:0]   gid;
    pna_grp_t          grp;
  } pna_parse_dec_t;

  // Output buffer entry shared by pass-through and replica beats
  typedef struct packed {
    logic            repl;
    pna_beat_t       beat;
    logic            retire;       // last beat of a looked-up pass-through frame
    logic            ver;
    logic [GidW-1:0] gid;
    pna_grp_t        grp;
    logic [LenW-1:0] frame_bytes;
    logic            len_err;
  } pna_parse_out_t;

endpackage
