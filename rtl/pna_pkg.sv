// Shared types and constants of the Panaro-INA engine.
package pna_pkg;

  // Shared constants: no single unit uses every one of them.
  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // FIXED SIZES
  // ---------------------------------------------------------------------------
  localparam int unsigned DataW = 512;
  localparam int unsigned BeatBytes = 64;
  localparam int unsigned BeatBytesW = 6;  // byte index in a beat
  localparam int unsigned LaneW = 32;
  localparam int unsigned Lanes = DataW / LaneW;
  localparam int unsigned HalfLanes = DataW / 16;

  localparam int unsigned SidW = 128;
  localparam int unsigned LocFuncW = 64;  // address bits 127:64
  localparam int unsigned PlenW = 7;  // prefix length 0 to 64
  localparam int unsigned MaxSegs = 8;
  localparam int unsigned HdrMaxBytes = 192;  // Ethernet, IPv6 and SRH
  localparam int unsigned HdrMaxBeats = 3;
  localparam int unsigned HdrBytesW = 8;
  localparam int unsigned LenW = 16;  // byte lengths
  localparam int unsigned EthHdrBytes = 14;
  localparam int unsigned Ip6HdrBytes = 40;
  localparam int unsigned Ip6Offset = 14;  // first byte of the IPv6 header
  localparam int unsigned SrhOffset = 54;  // first byte of the SRH

  localparam int unsigned QidW = 8;
  localparam int unsigned PidW = 6;
  localparam int unsigned SeqW = 16;
  localparam int unsigned EpochW = 16;
  localparam int unsigned GidW = 8;
  localparam int unsigned FaninW = 7;  // 1 to 64
  localparam int unsigned SlotW = 8;  // slot index
  localparam int unsigned SlotsW = 9;  // slot count 2 to 256
  localparam int unsigned LinesW = 6;  // data lines per slot 1 to 32
  localparam int unsigned LineW = 12;  // pool line address
  localparam int unsigned CtxW = 12;  // producer context index
  localparam int unsigned GuardW = 10;  // guard entry index
  localparam int unsigned ChildW = 11;  // child table index
  localparam int unsigned ChildCntW = 7;  // children per group 0 to 64
  localparam int unsigned CbatchW = 8;  // credit_batch 1 to 128
  localparam int unsigned CreditW = 16;  // credit counts
  localparam int unsigned CntW = 48;  // statistics counters

  localparam int unsigned NumCtx = 4096;
  localparam int unsigned NumGroups = 256;
  localparam int unsigned NumChildren = 2048;
  localparam int unsigned MaxChildren = 64;
  localparam int unsigned NumPrefixes = 4096;
  localparam int unsigned NumAclRules = 256;
  localparam int unsigned RuleW = 8;  // ACL rule index
  localparam int unsigned GuardLines = 1024;
  localparam int unsigned SlotCntEntries = 1024;
  localparam int unsigned ReplLines = 512;  // 32 KB replica buffer
  localparam int unsigned ReplLineW = 9;
  localparam int unsigned HdrLines = 3;  // header lines at the start of a slot
  localparam int unsigned AggMaxLines = 35;  // 3 header lines and 32 data lines
  localparam int unsigned CarryW = 7;  // signed saturating carry count, -32 to +32

  localparam int unsigned AxilAddrW = 12;
  localparam int unsigned AxilDataW = 32;

  // Ethernet and SRv6 field values
  localparam logic [15:0] EtherTypeIpv6 = 16'h86dd;
  localparam logic [7:0] NextHdrRouting = 8'd43;
  localparam logic [7:0] NextHdrNone = 8'd59;
  localparam logic [7:0] RoutingTypeSrh = 8'd4;

  // ---------------------------------------------------------------------------
  // ENUMS
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    BehavReduce    = 2'd0,
    BehavReplicate = 2'd1,
    BehavCredit    = 2'd2,
    BehavLocator   = 2'd3
  } pna_behav_e;

  typedef enum logic [2:0] {
    OpSum = 3'd0,
    OpMin = 3'd1,
    OpMax = 3'd2,
    OpAnd = 3'd3,
    OpOr  = 3'd4,
    OpXor = 3'd5
  } pna_op_e;

  // Lane type; saturation is a separate flag and is legal with OpSum only
  typedef enum logic [1:0] {
    TypeS32 = 2'd0,
    TypeU32 = 2'd1,
    TypeS16 = 2'd2,
    TypeU16 = 2'd3
  } pna_type_e;

  typedef enum logic [1:0] {
    DestSink  = 2'd0,
    DestUp    = 2'd1,
    DestLocal = 2'd2
  } pna_dest_e;

  typedef enum logic [3:0] {
    OpcSidAdd      = 4'h1,
    OpcSidDel      = 4'h2,
    OpcAclAdd      = 4'h3,
    OpcAclDel      = 4'h4,
    OpcQueueOpen   = 4'h5,
    OpcQueueClose  = 4'h6,
    OpcQueueReplay = 4'h7,
    OpcGroupSet    = 4'h8,
    OpcCommit      = 4'h9,
    OpcStatRead    = 4'ha
  } pna_opcode_e;

  typedef enum logic [7:0] {
    StatusOk          = 8'h00,
    StatusBadOpcode   = 8'h01,
    StatusBadLength   = 8'h02,
    StatusBadParam    = 8'h03,
    StatusTableFull   = 8'h04,
    StatusDuplicate   = 8'h05,
    StatusNotFound    = 8'h06,
    StatusBadArg      = 8'h07,
    StatusQueueBusy   = 8'h08,
    StatusQueueClosed = 8'h09,
    StatusIndexBusy   = 8'h0a
  } pna_status_e;

  // Where the ingress FIFO sends a frame
  typedef enum logic [2:0] {
    SteerDrop   = 3'd0,
    SteerPass   = 3'd1,
    SteerAccum  = 3'd2,
    SteerRepl   = 3'd3,
    SteerCredit = 3'd4
  } pna_steer_e;

  typedef enum logic [3:0] {
    ErrNone      = 4'd0,
    ErrMalformed = 4'd1,
    ErrUnmatched = 4'd2,
    ErrAclDeny   = 4'd3,
    ErrInactive  = 4'd4,
    ErrStale     = 4'd5,
    ErrLength    = 4'd6,
    ErrSeq       = 4'd7,
    ErrNoCredit  = 4'd8
  } pna_err_e;

  // Statistics counter identifiers; per-queue counters exist for the ids marked Q
  typedef enum logic [4:0] {
    CntFramesIn     = 5'd0,
    CntLocalAgg     = 5'd1,   // Q, aggregates written to the replica buffer
    CntPassThrough  = 5'd2,
    CntContribOk    = 5'd3,   // Q
    CntAggSent      = 5'd4,   // Q
    CntReplicaSent  = 5'd5,
    CntCreditSent   = 5'd6,   // Q
    CntCreditIn     = 5'd7,   // Q
    CntErrMalformed = 5'd8,
    CntErrUnmatched = 5'd9,
    CntErrAclDeny   = 5'd10,  // Q
    CntErrInactive  = 5'd11,  // Q
    CntErrStale     = 5'd12,  // Q
    CntErrLength    = 5'd13,  // Q
    CntErrSeq       = 5'd14,  // Q
    CntErrNoCredit  = 5'd15,  // Q
    CntReplFrames   = 5'd16,
    CntAggDropped   = 5'd17   // Q, staged aggregate dropped on latch or close
  } pna_cnt_e;

  localparam int unsigned NumCnt = 18;

  // Ids with a per-queue counter, 32 bits wide so that any 5-bit id indexes it
  localparam logic [31:0] CntQueueMask = (32'(1) << CntLocalAgg)
      | (32'(1) << CntContribOk) | (32'(1) << CntAggSent)
      | (32'(1) << CntCreditSent) | (32'(1) << CntCreditIn)
      | (32'(1) << CntErrAclDeny) | (32'(1) << CntErrInactive)
      | (32'(1) << CntErrStale) | (32'(1) << CntErrLength)
      | (32'(1) << CntErrSeq) | (32'(1) << CntErrNoCredit)
      | (32'(1) << CntAggDropped);

  typedef enum logic [1:0] {
    QcmdOpen   = 2'd0,
    QcmdClose  = 2'd1,
    QcmdReplay = 2'd2
  } pna_qcmd_kind_e;

  typedef enum logic [1:0] {
    QueueEventOpen   = 2'd0,  // initialize the queue's state from cfg
    QueueEventReplay = 2'd1,  // discard and restart at cfg.epoch
    QueueEventClose  = 2'd2   // discard and leave closed
  } pna_queue_event_kind_e;

  // ---------------------------------------------------------------------------
  // STREAMS
  // ---------------------------------------------------------------------------
  // Raw frame beat: bytes 0 to len_m1 are valid; len_m1 is 63 except on the last beat
  typedef struct packed {
    logic [DataW-1:0]      data;
    logic [BeatBytesW-1:0] len_m1;
    logic                  last;
  } pna_beat_t;

  // Accumulator beat, released from the ingress FIFO in the internal format
  typedef struct packed {
    logic [DataW-1:0]  data;
    logic [LineW-1:0]  line;       // pool line this beat writes
    logic [GuardW-1:0] guard;      // guard entry (signed saturating data beats)
    logic              hdr;        // raw header beat
    logic [1:0]        idx_hdr;    // header line index 0 to 2
    logic [LinesW-1:0] idx_data;   // data line index in the slot
    logic              wr;         // beat writes its line
    logic              first;      // first arrival in the slot: write without reading
    logic              complete;   // contribution completes the slot
    logic              last;       // last beat of the contribution
    logic              len_err;    // with last: frame length differs from the stated length
    pna_op_e           op;
    pna_type_e         typ;
    logic              sat;
    logic [QidW-1:0]   qid;
    logic [SlotW-1:0]  slot;
  } pna_acc_beat_t;

  // Line forwarded from the accumulator for a completing contribution
  typedef struct packed {
    logic [DataW-1:0] data;
    logic [5:0]       idx;   // 0 to 2 header lines, 3 onwards data lines
    logic             last;  // final line of this aggregate
    logic [QidW-1:0]  qid;
    logic [SlotW-1:0] slot;
  } pna_acc_fwd_t;

  // Completion of a completing contribution in the pool
  typedef struct packed {
    logic [QidW-1:0]  qid;
    logic [SlotW-1:0] slot;
    logic             ok;  // length checks passed, slot may be emitted
  } pna_acc_cmpl_t;

  // Release of a completing contribution from the ingress FIFO
  typedef struct packed {
    logic [QidW-1:0]  qid;
    logic [SlotW-1:0] slot;
  } pna_cmpl_rel_t;

  // Every contribution leaving the accumulator
  typedef struct packed {
    logic [QidW-1:0] qid;
    logic            len_err;
  } pna_acc_done_t;

  // ---------------------------------------------------------------------------
  // DECISION PATH
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SidW-1:0]     da;
    logic [LocFuncW-1:0] sa_pfx;  // source address bits 127:64
    logic [EpochW-1:0]   tag;     // SRH Tag
    logic                ver;     // table version tag
  } pna_lkup_req_t;

  typedef struct packed {
    logic       hit;
    pna_behav_e behav;
  } pna_lpm_res_t;

  // ACL result, one per lookup request, in the same cycle as the SID result
  typedef struct packed {
    logic             match;   // a rule live in the request's version matches
    logic             permit;  // the first match permits; 0 without a match
    logic [RuleW-1:0] rule;    // first matching rule
  } pna_acl_res_t;

  // Header checks, sent once per lookup request when the header is complete
  typedef struct packed {
    logic                 malformed;   // SRH structure, header over 192 bytes, or frame ends inside it
    logic                 da_match;    // DA equals Segment List[SL]
    logic                 sl_zero;
    logic [HdrBytesW-1:0] hdr_bytes;   // Ethernet, IPv6 and SRH
    logic [LenW-1:0]      pay_bytes;   // stated IPv6 payload length minus the SRH length
  } pna_hdr_info_t;

  typedef struct packed {
    logic [ChildW-1:0]    base;
    logic [ChildCntW-1:0] count;
  } pna_grp_t;

  // Decision returned to the ingress FIFO in lookup order
  typedef struct packed {
    pna_steer_e        steer;
    pna_err_e          err;
    logic [QidW-1:0]   qid;
    logic              qid_valid;   // qid is known (for statistics)
    logic [SlotW-1:0]  slot;
    logic [LineW-1:0]  slot_line;   // first line of the slot
    logic [GuardW-1:0] guard_line;  // guard entry of data line 0
    logic [LinesW-1:0] lines;       // data lines per slot
    logic              first;
    logic              complete;
    pna_op_e           op;
    pna_type_e         typ;
    logic              sat;
    logic [GidW-1:0]   gid;         // REPLICATE
    pna_grp_t          grp;         // REPLICATE group entry of the frame's version
  } pna_decision_t;

  // ---------------------------------------------------------------------------
  // QUEUES
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [FaninW-1:0]  fanin;
    logic [SlotsW-1:0]  slots;
    logic [LinesW-1:0]  lines;         // bytes / 64
    pna_op_e            op;
    pna_type_e          typ;
    logic               sat;
    logic [EpochW-1:0]  epoch;
    pna_dest_e          dest;
    logic [CbatchW-1:0] credit_batch;
    logic [CreditW-1:0] up_credits;
    logic [LineW-1:0]   line_base;
    logic [CtxW-1:0]    ctx_base;
    logic [GuardW-1:0]  guard_base;
    logic [ChildW-1:0]  ret_base;      // child entry of producer 0's return SID
    logic [GidW-1:0]    local_gid;
    logic [63:0]        up_prefix;     // parent source prefix, bits 127:64
    logic [PlenW-1:0]   up_plen;
  } pna_qcfg_t;

  typedef struct packed {
    pna_qcmd_kind_e   kind;
    logic [QidW-1:0]  qid;
    logic [EpochW-1:0] epoch;  // replay
    pna_qcfg_t        cfg;     // open
  } pna_qcmd_t;

  // Queue state change broadcast by pna_ctx to the units that keep per-queue state
  typedef struct packed {
    pna_queue_event_kind_e   kind;
    logic [QidW-1:0] qid;
    pna_qcfg_t       cfg;
  } pna_queue_event_t;

  // ---------------------------------------------------------------------------
  // CREDITS
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SidW-1:0]    ret_sid;
    logic [QidW-1:0]    qid;
    logic [EpochW-1:0]  epoch;
    logic [CreditW-1:0] count;
  } pna_credit_packet_t;

  // Credit record taken in from a CREDIT frame
  typedef struct packed {
    logic [QidW-1:0]    qid;       // from the SID argument
    logic [15:0]        rec_qid;
    logic [EpochW-1:0]  rec_epoch;
    logic [31:0]        rec_count;
    logic               tag_ok;    // record epoch equals the SRH Tag
    logic               len_err;
  } pna_credit_intake_t;

  // ---------------------------------------------------------------------------
  // REPLICATION
  // ---------------------------------------------------------------------------
  typedef struct packed {
    pna_beat_t        beat;
    logic             ver;
    logic [GidW-1:0]  gid;
    pna_grp_t         grp;
    logic [LenW-1:0]  frame_bytes;  // stated frame length
    logic             len_err;      // with last: frame length differs from the stated length
  } pna_rpl_beat_t;

  typedef struct packed {
    pna_beat_t       beat;
    logic [GidW-1:0] gid;
  } pna_local_aggregate_beat_t;

  // ---------------------------------------------------------------------------
  // TABLE COMMANDS
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              del;
    logic [LocFuncW-1:0] prefix;
    logic [PlenW-1:0]  plen;
    pna_behav_e        behav;
  } pna_sid_cmd_t;

  typedef struct packed {
    logic                del;
    logic [RuleW-1:0]    rule;
    logic                permit;
    logic [LocFuncW-1:0] prefix;  // source prefix bits 127:64, zero past plen
    logic [PlenW-1:0]    plen;    // 0 to 64
    logic [QidW-1:0]     qid_lo;
    logic [QidW-1:0]     qid_hi;
    logic [PidW-1:0]     pid_lo;
    logic [PidW-1:0]     pid_hi;
  } pna_acl_cmd_t;

  typedef struct packed {
    logic [ChildW-1:0] idx;
    logic [SidW-1:0]   sid;
  } pna_child_wr_t;

  typedef struct packed {
    logic [GidW-1:0] gid;
    pna_grp_t        grp;
  } pna_grp_wr_t;

  typedef struct packed {
    logic            global_cnt;  // read the global counter, not the queue's
    logic [QidW-1:0] qid;
    pna_cnt_e        id;
  } pna_stat_rd_t;

  typedef struct packed {
    pna_opcode_e  opcode;
    logic [15:0]  tag;
    pna_status_e  status;
    logic [63:0]  data;
  } pna_result_t;

  // Statistics event
  typedef struct packed {
    pna_cnt_e        id;
    logic            qid_valid;
    logic [QidW-1:0] qid;
  } pna_stat_ev_t;

  localparam int unsigned NumStatSrc = 6;  // ctx, parse intake, parse release, emit, credit, repl

  // ---------------------------------------------------------------------------
  // COMMAND DESCRIPTORS
  // ---------------------------------------------------------------------------
  // Header word: opcode, length in words including the header, tag
  typedef struct packed {
    pna_opcode_e opcode;
    logic [11:0] length;
    logic [15:0] tag;
  } pna_cmd_hdr_t;

  localparam int unsigned CmdLenSidAdd = 5;
  localparam int unsigned CmdLenSidDel = 4;
  localparam int unsigned CmdLenAclAdd = 5;
  localparam int unsigned CmdLenAclDel = 2;
  localparam int unsigned CmdLenQueueOpen = 10;
  localparam int unsigned CmdLenQueueClose = 2;
  localparam int unsigned CmdLenQueueReplay = 2;
  localparam int unsigned CmdLenGroupSetBase = 2;  // plus four words per child
  localparam int unsigned CmdLenCommit = 1;
  localparam int unsigned CmdLenStatRead = 2;

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  localparam logic [AxilAddrW-1:0] RegId = 12'h000;
  localparam logic [AxilAddrW-1:0] RegParam = 12'h004;
  localparam logic [AxilAddrW-1:0] RegStatus = 12'h008;
  localparam logic [AxilAddrW-1:0] RegCmdFifo = 12'h00c;
  localparam logic [AxilAddrW-1:0] RegCmdSpace = 12'h010;
  localparam logic [AxilAddrW-1:0] RegResHdr = 12'h014;
  localparam logic [AxilAddrW-1:0] RegResData0 = 12'h018;
  localparam logic [AxilAddrW-1:0] RegResData1 = 12'h01c;
  localparam logic [AxilAddrW-1:0] RegResCount = 12'h020;
  localparam logic [AxilAddrW-1:0] RegIrqStatus = 12'h024;
  localparam logic [AxilAddrW-1:0] RegIrqEnable = 12'h028;
  localparam logic [AxilAddrW-1:0] RegVersion = 12'h02c;
  localparam logic [AxilAddrW-1:0] RegSrcAddr0 = 12'h030;  // bits 127:96
  localparam logic [AxilAddrW-1:0] RegSrcAddr1 = 12'h034;
  localparam logic [AxilAddrW-1:0] RegSrcAddr2 = 12'h038;
  localparam logic [AxilAddrW-1:0] RegSrcAddr3 = 12'h03c;  // bits 31:0
  localparam logic [AxilAddrW-1:0] RegEthDstHi = 12'h040;  // destination MAC bits 47:16
  localparam logic [AxilAddrW-1:0] RegEthDstLo = 12'h044;  // destination MAC bits 15:0
  localparam logic [AxilAddrW-1:0] RegEthSrcHi = 12'h048;
  localparam logic [AxilAddrW-1:0] RegEthSrcLo = 12'h04c;
  localparam logic [AxilAddrW-1:0] RegHopLimit = 12'h050;
  localparam logic [AxilAddrW-1:0] RegScratch = 12'h054;

  // ID register: "PNA", then the release's major and minor numbers
  localparam logic [23:0] IdSignature = 24'h504e41;
  localparam logic [3:0] ReleaseMajor = 4'd1;
  localparam logic [3:0] ReleaseMinor = 4'd0;
  localparam logic [31:0] IdValue = {IdSignature, ReleaseMajor, ReleaseMinor};
  localparam int unsigned CmdFifoWords = 512;
  localparam int unsigned ResFifoEntries = 32;

  // Interrupt status bits
  localparam int unsigned IrqResult = 0;  // a result was posted
  localparam int unsigned IrqReject = 1;  // a command was rejected
  localparam int unsigned IrqCmdOverflow = 2;  // a command word found the FIFO full
  localparam int unsigned IrqLatch = 3;  // a queue latched
  localparam int unsigned IrqInitDone = 4;
  localparam int unsigned IrqBits = 5;

  // Engine registers seen by the credit-packet builder
  typedef struct packed {
    logic [SidW-1:0] src_addr;
    logic [47:0]     eth_dst;
    logic [47:0]     eth_src;
    logic [7:0]      hop_limit;
  } pna_regs_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
