// Change of the bottom node of a path: new internal word, new bucket or new child node.
module pna_sid_lpm_bottom #(
    parameter  int unsigned KeyW        = 64,
    parameter  int unsigned RootBits    = 9,
    parameter  int unsigned Stride      = 5,
    parameter  int unsigned Levels      = 11,
    parameter  int unsigned DataW       = 2,
    parameter  int unsigned NPtrW       = 10,
    parameter  int unsigned LPtrW       = 13,
    localparam int unsigned FanW        = 1 << Stride,
    localparam int unsigned NodeFmtW    = 2 * FanW + NPtrW + LPtrW + DataW + 5,
    localparam int unsigned PfxW        = KeyW + $clog2(KeyW + 1) + DataW,
    localparam int unsigned LvlW        = $clog2(Levels + 2),
    localparam int unsigned RebuildReqW = NodeFmtW + 4 * FanW + LvlW + Stride + 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Decision
    input logic start_i,
    input logic [2:0] route_i,
    input logic [LvlW-1:0] level_i,  // level of the bottom node, 0 for the root entry
    input logic [NodeFmtW-1:0] bot_i,
    input logic [Stride-1:0] branch_i,
    input logic [FanW-1:0] new_hi_i,
    input logic [FanW-1:0] new_lo_i,
    input logic [2:0][PfxW-1:0] mk_pfx_i,
    input logic [DataW:0] mk_fb_i,
    output logic done_o,
    output logic fail_o,  // no blocks left
    output logic node_valid_o,  // node_o takes the place of the branch
    output logic [NodeFmtW-1:0] node_o,

    // Block rebuild
    output logic                   rebuild_start_o,
    output logic [RebuildReqW-1:0] rebuild_req_o,
    input  logic                   rebuild_done_i,
    input  logic                   rebuild_fail_i,
    input  logic [   NodeFmtW-1:0] rebuild_cur_i,

    // Subtree builder
    output logic                          mk_start_o,
    output logic [    LvlW-1:0]           mk_top_o,
    output logic [         2:0][PfxW-1:0] mk_pfx_o,
    output logic                          mk_fb_v_o,
    output logic [   DataW-1:0]           mk_fb_d_o,
    input  logic                          mk_done_i,
    input  logic                          mk_fail_i,
    input  logic [NodeFmtW-1:0]           mk_node_i
);

  `include "pna_assert.svh"
  `include "pna_sid_lpm_types.svh"

  if (NodeFmtW != $bits(
          node_t
      ) || PfxW != $bits(
          pfx_t
      ) || LvlW != LevelW || RebuildReqW != $bits(
          rebuild_req_t
      )) begin : g_width_check
    $error("pna_sid_lpm_bottom: port widths do not match the word formats");
  end

  typedef enum logic [2:0] {
    StIdle,
    StBuild,  // subtree builder running
    StLeaf,
    StCall,   // block rebuild running
    StChild,
    StDone
  } state_e;

  // Block rebuild calls of the bottom node
  typedef enum logic [1:0] {
    CallInt,     // new internal word
    CallBucket,  // new bucket at the branch
    CallLeaf,    // bucket leaves for a new child node
    CallChild    // new child node at the branch
  } call_e;

  route_e route;
  node_t  bot;

  assign route = route_e'(route_i);
  assign bot   = node_t'(bot_i);

  state_e state_q, state_d;
  call_e call_q, call_d;
  logic root_q;  // the new node goes into the root entry
  logic rebuild_start_q, rebuild_start_d;
  logic mk_start_q, mk_start_d;
  node_t cur_q, cur_d;

  // SEQUENCER
  always_comb begin
    state_d         = state_q;
    call_d          = call_q;
    cur_d           = cur_q;
    rebuild_start_d = 1'b0;
    mk_start_d      = 1'b0;
    done_o          = 1'b0;
    fail_o          = 1'b0;
    node_valid_o    = 1'b0;
    node_o          = cur_q;

    unique case (state_q)
      // The node is loaded while idle, so that the start does not reach its register
      StIdle: begin
        cur_d = bot;
        if (start_i) begin
          if (route == RouteRootNode || route == RouteNewNode) begin
            mk_start_d = 1'b1;
            state_d    = StBuild;
          end else begin
            call_d          = (route == RouteInt) ? CallInt : CallBucket;
            rebuild_start_d = 1'b1;
            state_d         = StCall;
          end
        end
      end

      StBuild: begin
        if (mk_done_i) begin
          node_valid_o = 1'b1;
          node_o       = node_t'(mk_node_i);
          if (mk_fail_i || root_q) begin
            done_o  = 1'b1;
            fail_o  = mk_fail_i;
            state_d = StIdle;
          end else begin
            state_d = StLeaf;
          end
        end
      end

      StLeaf: begin
        call_d          = CallLeaf;
        rebuild_start_d = 1'b1;
        state_d         = StCall;
      end

      StCall: begin
        if (rebuild_done_i) begin
          cur_d = node_t'(rebuild_cur_i);
          if (rebuild_fail_i) begin
            done_o  = 1'b1;
            fail_o  = 1'b1;
            state_d = StIdle;
          end else begin
            state_d = (call_q == CallLeaf) ? StChild : StDone;
          end
        end
      end

      StChild: begin
        call_d          = CallChild;
        rebuild_start_d = 1'b1;
        state_d         = StCall;
      end

      StDone: begin
        done_o       = 1'b1;
        node_valid_o = 1'b1;
        state_d      = StIdle;
      end

      default: state_d = StIdle;
    endcase
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= StIdle;
      rebuild_start_q <= 1'b0;
      mk_start_q <= 1'b0;
    end else begin
      state_q    <= state_d;
      rebuild_start_q <= rebuild_start_d;
      mk_start_q <= mk_start_d;
    end
  end

  always_ff @(posedge clk_i) begin
    call_q <= call_d;
    cur_q  <= cur_d;
    if (state_q == StIdle) begin
      root_q <= level_i == '0;
    end
  end

  // OUTPUTS
  // Everything but the current node and the call holds from the decision.
  rebuild_req_t rebuild_req;

  always_comb begin
    rebuild_req.leaf   = call_q == CallBucket || call_q == CallLeaf;
    rebuild_req.level  = level_i;
    rebuild_req.cur    = cur_q;
    rebuild_req.old_hi = bot.hi;
    rebuild_req.old_lo = bot.lo;
    rebuild_req.new_hi = new_hi_i;
    rebuild_req.new_lo = new_lo_i;
    rebuild_req.tgt_v  = call_q == CallBucket || call_q == CallChild;
    rebuild_req.tgt    = branch_i;
    rebuild_req.wmode  = call_q == CallInt;
  end

  assign rebuild_start_o = rebuild_start_q;
  assign rebuild_req_o = rebuild_req;

  assign mk_start_o = mk_start_q;
  assign mk_top_o = level_i + 1'b1;
  assign mk_pfx_o = mk_pfx_i;
  assign mk_fb_v_o = mk_fb_i[DataW];
  assign mk_fb_d_o = mk_fb_i[DataW-1:0];

  // ASSERTIONS
  `PNA_ASSERT(start_when_idle, start_i |-> state_q == StIdle)
  `PNA_ASSERT(bottom_route,
              start_i |-> route inside {RouteRootNode, RouteInt, RouteNewNode, RouteBucket})

endmodule
