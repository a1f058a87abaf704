// Copy of one node of the path above the change, with the changed branch in place.
module pna_sid_lpm_pathcopy #(
    parameter  int unsigned KeyW        = 64,
    parameter  int unsigned RootBits    = 9,
    parameter  int unsigned Stride      = 5,
    parameter  int unsigned Levels      = 11,
    parameter  int unsigned DataW       = 2,
    parameter  int unsigned NPtrW       = 10,
    parameter  int unsigned LPtrW       = 13,
    parameter  int unsigned BankW       = 4,
    parameter  int unsigned AddrW       = 13,
    localparam int unsigned FanW        = 1 << Stride,
    localparam int unsigned NodeFmtW    = 2 * FanW + NPtrW + LPtrW + DataW + 5,
    localparam int unsigned LvlW        = $clog2(Levels + 2),
    localparam int unsigned RebuildReqW = NodeFmtW + 4 * FanW + LvlW + Stride + 3
) (
    input logic clk_i,
    input logic rst_ni,

    // One level per call; the level and the replacement hold until done_o
    input logic start_i,
    input logic [LvlW-1:0] level_i,
    input logic [KeyW-1:0] key_i,
    input logic [Levels:1][NodeFmtW-1:0] path_i,
    input logic [Levels:1] path_priv_i,
    input logic [1:0] rep_i,
    input logic [1:0] rep_cnt_i,
    output logic done_o,
    output logic fail_o,  // no blocks left
    output logic root_o,  // level 0: the root entry comes next
    output logic removed_o,  // the node went away, the replacement stays
    output logic [NodeFmtW-1:0] node_o,  // otherwise the copy replaces the branch above

    // Block rebuild
    output logic                   rebuild_start_o,
    output logic [RebuildReqW-1:0] rebuild_req_o,
    input  logic                   rebuild_done_i,
    input  logic                   rebuild_fail_i,
    input  logic [   NodeFmtW-1:0] rebuild_cur_i,

    // Release of a node that lost its last content
    output logic             jnl_valid_o,
    output logic [BankW-1:0] jnl_bank_o,
    output logic [AddrW-1:0] jnl_ptr_o,
    output logic             jnl_priv_o
);

  `include "pna_assert.svh"
  `include "pna_sid_lpm_types.svh"

  if (NodeFmtW != $bits(
          node_t
      ) || LvlW != LevelW || RebuildReqW != $bits(
          rebuild_req_t
      )) begin : g_width_check
    $error("pna_sid_lpm_pathcopy: port widths do not match the word formats");
  end

  typedef enum logic [2:0] {
    StIdle,
    StRead,
    StChoose,
    StCall,
    StLeaf,
    StDone
  } state_e;

  // Block rebuild calls of one node
  typedef enum logic [1:0] {
    CallChild,  // new child node at the branch
    CallDrop,   // the child at the branch goes
    CallBucket  // new bucket at the branch
  } call_e;

  state_e state_q, state_d;
  call_e call_q, call_d;
  node_t cur_q, cur_d;
  logic [Fan-1:0] old_hi_q, old_hi_d, old_lo_q, old_lo_d;
  logic [Fan-1:0] new_hi_q, new_hi_d, new_lo_q, new_lo_d;
  logic rebuild_start_q, rebuild_start_d;
  logic               chain_q;  // the node holds nothing but the child on the path

  rep_e               rep;
  logic  [  LvlW-1:0] up_lvl;
  node_t              up_in;
  logic  [Stride-1:0] up_branch;

  assign rep       = rep_e'(rep_i);
  assign up_lvl    = (level_i == '0) ? LvlW'(1) : level_i;
  assign up_in     = owned(path_i[up_lvl], path_priv_i[up_lvl]);
  assign up_branch = level_bits(key_i, level_i);

  // SEQUENCER
  always_comb begin
    state_d         = state_q;
    call_d          = call_q;
    cur_d           = cur_q;
    old_hi_d        = old_hi_q;
    old_lo_d        = old_lo_q;
    new_hi_d        = new_hi_q;
    new_lo_d        = new_lo_q;
    rebuild_start_d = 1'b0;
    done_o          = 1'b0;
    fail_o          = 1'b0;
    root_o          = 1'b0;
    removed_o       = 1'b0;
    jnl_valid_o     = 1'b0;
    jnl_bank_o      = BankW'(level_i) + 1'b1;
    jnl_ptr_o       = AddrW'(cur_q.cptr);
    jnl_priv_o      = cur_q.cpriv;

    unique case (state_q)
      // The node one level up is registered in a cycle of its own
      StRead: begin
        cur_d   = up_in;
        state_d = StChoose;
      end

      StChoose: begin
        old_hi_d = cur_q.hi;
        old_lo_d = cur_q.lo;
        new_hi_d = cur_q.hi;
        new_lo_d = cur_q.lo;
        if (level_i == '0) begin
          done_o  = 1'b1;
          root_o  = 1'b1;
          state_d = StIdle;
        end else if (rep == RepNode) begin
          call_d          = CallChild;
          rebuild_start_d = 1'b1;
          state_d         = StCall;
        end else if (chain_q) begin
          // A node whose only content collapsed goes away too
          jnl_valid_o = 1'b1;
          done_o      = 1'b1;
          removed_o   = 1'b1;
          state_d     = StIdle;
        end else begin
          {new_hi_d[up_branch], new_lo_d[up_branch]} = rep_cnt_i;
          call_d                                     = CallDrop;
          rebuild_start_d                            = 1'b1;
          state_d                                    = StCall;
        end
      end

      StCall: begin
        if (rebuild_done_i) begin
          cur_d = node_t'(rebuild_cur_i);
          if (rebuild_fail_i) begin
            done_o  = 1'b1;
            fail_o  = 1'b1;
            state_d = StIdle;
          end else begin
            state_d = (call_q == CallDrop && rep == RepBucket) ? StLeaf : StDone;
          end
        end
      end

      StLeaf: begin
        call_d          = CallBucket;
        rebuild_start_d = 1'b1;
        state_d         = StCall;
      end

      StDone: begin
        done_o  = 1'b1;
        state_d = StIdle;
      end

      default: state_d = StIdle;
    endcase

    // The next level may start in the cycle that this one is done
    if (start_i) begin
      state_d = StRead;
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= StIdle;
      rebuild_start_q <= 1'b0;
    end else begin
      state_q    <= state_d;
      rebuild_start_q <= rebuild_start_d;
    end
  end

  always_ff @(posedge clk_i) begin
    call_q   <= call_d;
    cur_q    <= cur_d;
    old_hi_q <= old_hi_d;
    old_lo_q <= old_lo_d;
    new_hi_q <= new_hi_d;
    new_lo_q <= new_lo_d;
    if (state_q == StRead) begin
      chain_q <= popcount(up_in.hi & up_in.lo) == RankW'(1) &&
          leaf_rank(up_in.hi, up_in.lo, '1) == '0 && !up_in.iv;
    end
  end

  // OUTPUTS
  assign node_o = cur_q;
  rebuild_req_t rebuild_req;

  always_comb begin
    rebuild_req.leaf   = call_q == CallBucket;
    rebuild_req.level  = level_i;
    rebuild_req.cur    = cur_q;
    rebuild_req.old_hi = old_hi_q;
    rebuild_req.old_lo = old_lo_q;
    rebuild_req.new_hi = new_hi_q;
    rebuild_req.new_lo = new_lo_q;
    rebuild_req.tgt_v  = call_q != CallDrop;
    rebuild_req.tgt    = up_branch;
    rebuild_req.wmode  = 1'b0;
  end

  assign rebuild_start_o = rebuild_start_q;
  assign rebuild_req_o   = rebuild_req;

  // ASSERTIONS
  `PNA_ASSERT(start_when_idle, start_i |-> state_q == StIdle || done_o)
  `PNA_ASSERT(path_copy_in_levels,
              (state_q == StRead || state_q == StChoose) |-> 32'(level_i) < Levels)
  `PNA_ASSERT(bucket_fits,
              state_q == StChoose && rep == RepBucket |-> rep_cnt_i inside {2'd1, 2'd2})

endmodule
