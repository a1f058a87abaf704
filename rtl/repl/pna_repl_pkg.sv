// Types and sizes shared by the sub-modules of the replica buffer.
package pna_repl_pkg;

  import pna_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  localparam int unsigned BankLines = ReplLines / 2;  // lines per bank, interleaved by line bit 0
  localparam int unsigned BankAddrW = ReplLineW - 1;
  localparam int unsigned RecDepth = 32;  // frames written and waiting for their copies
  localparam int unsigned OutDepth = 3;  // covers the read latency at one beat per cycle
  localparam int unsigned SpaceW = ReplLineW + 1;  // 0 to 512 lines
  localparam int unsigned MaxFrameBytes = ReplLines * BeatBytes;
  // Frames without children leave the record FIFO one a cycle and discards add at most one every
  // other cycle, so a retirement count stays within two of RecDepth.
  localparam int unsigned RetireCntW = $clog2(2 * RecDepth);

  // Frame bytes of the rewritten destination address
  localparam int unsigned DaOffset = 38;
  localparam int unsigned SidBytes = 16;

  // ---------------------------------------------------------------------------
  // TYPES
  // ---------------------------------------------------------------------------
  // Frame written whole into the ring; it starts at the ring's free pointer
  typedef struct packed {
    logic [ReplLineW-1:0] beats_m1;
    logic [BeatBytesW-1:0] last_len_m1;
    pna_grp_t grp;
    logic ver;  // table version in flight until the last copy
  } pna_repl_rec_t;

  // Replica beat in the output FIFO; the last beat of a frame's last copy retires the frame
  typedef struct packed {
    pna_beat_t beat;
    logic      retire;
    logic      ver;
  } pna_repl_out_t;

  // Source allowed to start the next frame in the ring
  typedef enum logic [1:0] {
    GrantNone = 2'd0,
    GrantRpl = 2'd1,
    GrantLocalAggregate = 2'd2
  } pna_repl_grant_e;

  // Group entry of the local aggregate being written
  typedef enum logic [1:0] {
    GrpWait   = 2'd0,  // read not granted yet
    GrpArrive = 2'd1,  // read data valid this cycle
    GrpHeld   = 2'd2
  } pna_repl_grp_st_e;

  /* verilator lint_on UNUSEDPARAM */

endpackage
