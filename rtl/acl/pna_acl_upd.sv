// Rule updates, reclaim cleanup and initialization of the ACL tables.
module pna_acl_upd
  import pna_pkg::*;
  import pna_acl_pkg::*;
#(
    parameter  int unsigned NumVectors = NumAclVectors,
    localparam int unsigned VecW       = $clog2(NumVectors)
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_busy_o,
    input  logic trie_init_busy_i,

    // Rule commands
    input  logic         cmd_valid_i,
    output logic         cmd_ready_o,
    input  pna_acl_cmd_t cmd_i,
    output logic         done_valid_o,
    output pna_status_e  done_status_o,

    // Rule-live masks
    input  logic [NumAclRules-1:0] live_mask_i,
    input  logic [NumAclRules-1:0] pend_mask_i,
    output logic                   mask_set_o,   // rule enters the pending version
    output logic                   mask_clr_o,   // rule leaves the pending version
    output logic                   mask_copy_o,  // pending mask takes the live mask
    output logic [      RuleW-1:0] mask_rule_o,
    output logic                   permit_we_o,
    output logic                   permit_o,

    input  logic reclaim_i,
    output logic reclaim_done_o,

    // Source trie commands
    output logic                trie_cmd_valid_o,
    input  logic                trie_cmd_ready_i,
    output logic                trie_cmd_del_o,
    output logic [LocFuncW-1:0] trie_cmd_key_o,
    output logic [   PlenW-1:0] trie_cmd_len_o,
    output logic [    VecW-1:0] trie_cmd_data_o,
    input  logic                trie_done_valid_i,
    input  logic [         1:0] trie_done_status_i,  // 0 ok, 1 duplicate, 2 not found, 3 full
    input  logic                trie_reclaim_done_i,

    // Tables shared with the lookups, usable only while tbl_free_i is high
    input  logic                   tbl_free_i,
    output logic                   vec_req_o,
    output logic                   vec_we_o,
    output logic [       VecW-1:0] vec_addr_o,
    output logic [NumAclRules-1:0] vec_wdata_o,
    input  logic [NumAclRules-1:0] vec_rdata_i,
    output logic                   qid_req_o,
    output logic                   qid_we_o,
    output logic [       QidW-1:0] qid_addr_o,
    output logic [NumAclRules-1:0] qid_wdata_o,
    input  logic [NumAclRules-1:0] qid_rdata_i,
    output logic                   pid_req_o,
    output logic                   pid_we_o,
    output logic [       PidW-1:0] pid_addr_o,
    output logic [NumAclRules-1:0] pid_wdata_o,
    input  logic [NumAclRules-1:0] pid_rdata_i
);

  `include "pna_assert.svh"

  localparam int unsigned WalkN = (NumVectors > NumQidRows) ? NumVectors : NumQidRows;
  localparam int unsigned IdxW = $clog2(WalkN);
  localparam int unsigned EntryW = $bits(acl_entry_t);
  localparam int unsigned RuleEntW = $bits(acl_rule_t);

  if (NumVectors > NumAclVectors || NumVectors < 4 || (1 << VecW) != NumVectors)
  begin : g_param_check
    $error("pna_acl_upd: NumVectors must be a power of two from 4 to NumAclVectors");
  end

  typedef enum logic [1:0] {
    TblVec = 2'd0,
    TblQid = 2'd1,
    TblPid = 2'd2
  } tbl_e;

  function automatic logic [LocFuncW-1:0] prefix_mask(input logic [PlenW-1:0] len);
    return ~({LocFuncW{1'b1}} >> len);
  endfunction

  // REGISTERS
  acl_state_e state_q, state_d;
  pna_acl_cmd_t cmd_q;
  logic [IdxW-1:0] idx_q, idx_d;
  tbl_e tbl_q, tbl_d;
  logic undo_q, undo_d;  // the walk clears the rule bit of a failed add
  logic [NumAclRules-1:0] acc_q, acc_d;  // OR of the vectors of the covering prefixes
  logic [NumAclRules-1:0] word_q, word_d;  // write data of a read-modify-write
  logic cover_q, cover_d;  // entry under walk lies inside the command's prefix
  logic covering_q, covering_d;  // entry under walk is a shorter prefix around it
  logic match_v_q, match_v_d;
  logic [VecW-1:0] match_idx_q, match_idx_d;
  logic free_v_q, free_v_d;
  logic [VecW-1:0] free_idx_q, free_idx_d;
  acl_entry_t ent_q, ent_d;  // entry of an existing prefix, or of the deleted rule
  logic [VecW-1:0] ent_idx_q, ent_idx_d;
  logic fresh_q, fresh_d;  // the add takes a new entry
  pna_status_e status_q, status_d;
  logic trie_rc_q, trie_rc_d;  // source trie has finished its reclaim
  logic [VecW:0] top_q, top_d;  // entries from here up are free, so walks stop below it
  logic [VecW:0] rc_top_q, rc_top_d;  // the same bound, rebuilt by the reclaim
  logic direct_wr;  // a range row is written back in the cycle after its read

  // Private tables
  logic e_req, e_we;
  logic [VecW-1:0] e_addr;
  acl_entry_t e_wdata, e_rdata;
  logic r_req, r_we;
  logic [RuleW-1:0] r_addr;
  acl_rule_t r_wdata, r_rdata;

  // Shared table access of the current state, steered by tbl_q
  logic tb_req, tb_we;
  logic [NumAclRules-1:0] tb_rdata;
  logic init_wr;

  logic [NumAclRules-1:0] rule_bit;
  logic [VecW-1:0] idx_vec;
  logic walk_last;
  logic range_last;
  logic [IdxW-1:0] range_hi;
  logic [IdxW-1:0] pass_last;

  assign rule_bit = NumAclRules'(1) << cmd_q.rule;
  assign idx_vec = VecW'(idx_q);
  assign walk_last = (VecW + 1)'(idx_q) + 1'b1 >= top_q;
  assign range_hi = (tbl_q == TblQid) ? IdxW'(cmd_q.qid_hi) : IdxW'(cmd_q.pid_hi);
  assign range_last = idx_q == range_hi;

  always_comb begin
    unique case (tbl_q)
      TblQid:  tb_rdata = qid_rdata_i;
      TblPid:  tb_rdata = pid_rdata_i;
      default: tb_rdata = vec_rdata_i;
    endcase
  end

  always_comb begin
    unique case (tbl_q)
      TblQid:  pass_last = IdxW'(NumQidRows - 1);
      TblPid:  pass_last = IdxW'(NumPidRows - 1);
      default: pass_last = IdxW'(NumVectors - 1);
    endcase
  end

  // ENTRY UNDER WALK
  logic walk_cover;
  logic walk_covering;
  logic walk_same;
  logic [LocFuncW-1:0] walk_diff;

  assign walk_diff = e_rdata.prefix ^ cmd_q.prefix;
  assign walk_cover = e_rdata.alloc && e_rdata.len >= cmd_q.plen && (walk_diff & prefix_mask(
      cmd_q.plen
  )) == '0;
  assign walk_covering = e_rdata.alloc && e_rdata.len < cmd_q.plen && (walk_diff & prefix_mask(
      e_rdata.len
  )) == '0;
  assign walk_same = walk_cover && e_rdata.len == cmd_q.plen;

  // SEQUENCER
  always_comb begin
    state_d          = state_q;
    idx_d            = idx_q;
    tbl_d            = tbl_q;
    undo_d           = undo_q;
    acc_d            = acc_q;
    word_d           = word_q;
    cover_d          = cover_q;
    covering_d       = covering_q;
    match_v_d        = match_v_q;
    match_idx_d      = match_idx_q;
    free_v_d         = free_v_q;
    free_idx_d       = free_idx_q;
    ent_d            = ent_q;
    ent_idx_d        = ent_idx_q;
    fresh_d          = fresh_q;
    status_d         = status_q;
    trie_rc_d        = trie_rc_q || trie_reclaim_done_i;
    top_d            = top_q;
    rc_top_d         = rc_top_q;
    direct_wr        = 1'b0;

    e_req            = 1'b0;
    e_we             = 1'b0;
    e_addr           = idx_vec;
    e_wdata          = '0;
    r_req            = 1'b0;
    r_we             = 1'b0;
    r_addr           = cmd_q.rule;
    r_wdata          = '0;
    tb_req           = 1'b0;
    tb_we            = 1'b0;
    init_wr          = 1'b0;

    cmd_ready_o      = 1'b0;
    done_valid_o     = 1'b0;
    trie_cmd_valid_o = 1'b0;
    mask_set_o       = 1'b0;
    mask_clr_o       = 1'b0;
    mask_copy_o      = 1'b0;
    permit_we_o      = 1'b0;
    reclaim_done_o   = 1'b0;

    unique case (state_q)
      // Entries and rules start unused, and the range tables empty
      StInit: begin
        if (tbl_free_i) begin
          init_wr = 1'b1;
          e_req   = 32'(idx_q) < NumVectors;
          e_we    = 1'b1;
          r_req   = 32'(idx_q) < NumQidRows;
          r_we    = 1'b1;
          r_addr  = RuleW'(idx_q);
          idx_d   = idx_q + 1'b1;
          if (32'(idx_q) == WalkN - 1) begin
            idx_d   = '0;
            state_d = StIdle;
          end
        end
      end

      StIdle: begin
        cmd_ready_o = !trie_init_busy_i;
        if (reclaim_i) begin
          idx_d     = '0;
          tbl_d     = TblVec;
          trie_rc_d = trie_reclaim_done_i;
          state_d   = StRcRd;
        end else if (cmd_valid_i && !trie_init_busy_i) begin
          state_d = cmd_i.del ? StDelRd : StAddRd;
        end
      end

      // ADD
      StAddRd: begin
        r_req   = 1'b1;
        state_d = StAddChk;
      end

      StAddChk: begin
        if (live_mask_i[cmd_q.rule] || pend_mask_i[cmd_q.rule] || r_rdata.dirty) begin
          status_d = StatusIndexBusy;
          state_d  = StDone;
        end else begin
          idx_d      = '0;
          tbl_d      = TblVec;
          acc_d      = '0;
          match_v_d  = 1'b0;
          free_v_d   = 1'b0;
          free_idx_d = '0;
          undo_d     = 1'b0;
          state_d    = (top_q == '0) ? StDecide : StWalkRd;
        end
      end

      // Every entry is visited: bit r goes into the vectors of the prefixes inside the new one, and the
      // vectors of the prefixes around it are collected for a new entry.
      StWalkRd: begin
        e_req   = 1'b1;
        state_d = StWalkEval;
      end

      StWalkEval: begin
        cover_d    = walk_cover;
        covering_d = walk_covering;
        if (walk_same && !undo_q) begin
          match_v_d   = 1'b1;
          match_idx_d = idx_vec;
          ent_d       = e_rdata;
        end
        if (!e_rdata.alloc && !free_v_q) begin
          free_v_d   = 1'b1;
          free_idx_d = idx_vec;
        end
        if (walk_cover || (walk_covering && !undo_q)) begin
          state_d = StVecRd;
        end else if (walk_last) begin
          state_d = undo_q ? StDone : StDecide;
        end else begin
          idx_d  = idx_q + 1'b1;
          e_req  = 1'b1;
          e_addr = VecW'(idx_q + 1'b1);
        end
      end

      StVecRd: begin
        if (tbl_free_i) begin
          tb_req  = 1'b1;
          state_d = StVecCap;
        end
      end

      StVecCap: begin
        if (covering_q) begin
          acc_d = acc_q | vec_rdata_i;
        end
        word_d = undo_q ? (vec_rdata_i & ~rule_bit) : (vec_rdata_i | rule_bit);
        if (cover_q) begin
          state_d = StVecWr;
        end else if (walk_last) begin
          state_d = StDecide;
        end else begin
          idx_d   = idx_q + 1'b1;
          state_d = StWalkRd;
        end
      end

      StVecWr: begin
        if (tbl_free_i) begin
          tb_req = 1'b1;
          tb_we  = 1'b1;
          if (walk_last) begin
            state_d = undo_q ? StDone : StDecide;
          end else begin
            idx_d   = idx_q + 1'b1;
            state_d = StWalkRd;
          end
        end
      end

      StDecide: begin
        if (match_v_q) begin
          ent_idx_d = match_idx_q;
          fresh_d   = 1'b0;
          state_d   = (ent_q.refs == '0) ? StTrieReq : StEntWr;
        end else if (free_v_q) begin
          ent_idx_d = free_idx_q;
          fresh_d   = 1'b1;
          state_d   = StTrieReq;
        end else if (32'(top_q) < NumVectors) begin
          ent_idx_d = VecW'(top_q);
          fresh_d   = 1'b1;
          state_d   = StTrieReq;
        end else begin
          status_d = StatusTableFull;
          undo_d   = 1'b1;
          idx_d    = '0;
          state_d  = StWalkRd;
        end
      end

      // Source trie insert of a new or revived prefix, or delete of a prefix without rules
      StTrieReq: begin
        trie_cmd_valid_o = 1'b1;
        if (trie_cmd_ready_i) begin
          state_d = StTrieWait;
        end
      end

      StTrieWait: begin
        if (trie_done_valid_i) begin
          if (trie_done_status_i == 2'd0) begin
            state_d = cmd_q.del ? StDelWr : fresh_q ? StNewVec : StEntWr;
          end else begin
            status_d = StatusTableFull;
            if (cmd_q.del) begin
              state_d = StDone;
            end else begin
              undo_d  = 1'b1;
              idx_d   = '0;
              state_d = StWalkRd;
            end
          end
        end
      end

      StNewVec: begin
        if (tbl_free_i) begin
          tb_req  = 1'b1;
          tb_we   = 1'b1;
          state_d = StEntWr;
        end
      end

      StEntWr: begin
        e_req  = 1'b1;
        e_we   = 1'b1;
        e_addr = ent_idx_q;
        if (fresh_q) begin
          if ((VecW + 1)'(ent_idx_q) >= top_q) begin
            top_d = (VecW + 1)'(ent_idx_q) + 1'b1;
          end
          e_wdata.alloc  = 1'b1;
          e_wdata.born   = 1'b1;
          e_wdata.refs   = RefW'(1);
          e_wdata.len    = cmd_q.plen;
          e_wdata.prefix = cmd_q.prefix;
        end else begin
          e_wdata      = ent_q;
          e_wdata.refs = ent_q.refs + 1'b1;
        end
        tbl_d   = TblQid;
        idx_d   = IdxW'(cmd_q.qid_lo);
        state_d = StRangeRd;
      end

      // Bit r into the qid rows lo to hi, then into the pid rows
      StRangeRd: begin
        if (tbl_free_i) begin
          tb_req  = 1'b1;
          state_d = StRangeCap;
        end
      end

      // The row goes back at once when the lookup leaves the tables free, else from the register
      StRangeCap: begin
        word_d  = tb_rdata | rule_bit;
        state_d = StRangeWr;
        if (tbl_free_i) begin
          tb_req    = 1'b1;
          tb_we     = 1'b1;
          direct_wr = 1'b1;
          if (!range_last) begin
            idx_d   = idx_q + 1'b1;
            state_d = StRangeRd;
          end else if (tbl_q == TblQid) begin
            tbl_d   = TblPid;
            idx_d   = IdxW'(cmd_q.pid_lo);
            state_d = StRangeRd;
          end else begin
            state_d = StRuleWr;
          end
        end
      end

      StRangeWr: begin
        if (tbl_free_i) begin
          tb_req = 1'b1;
          tb_we  = 1'b1;
          if (!range_last) begin
            idx_d   = idx_q + 1'b1;
            state_d = StRangeRd;
          end else if (tbl_q == TblQid) begin
            tbl_d   = TblPid;
            idx_d   = IdxW'(cmd_q.pid_lo);
            state_d = StRangeRd;
          end else begin
            state_d = StRuleWr;
          end
        end
      end

      StRuleWr: begin
        r_req         = 1'b1;
        r_we          = 1'b1;
        r_wdata.dirty = 1'b0;
        r_wdata.entry = VecIdxW'(ent_idx_q);
        mask_set_o    = 1'b1;
        permit_we_o   = 1'b1;
        status_d      = StatusOk;
        state_d       = StDone;
      end

      // DELETE
      StDelRd: begin
        if (!pend_mask_i[cmd_q.rule]) begin
          status_d = StatusNotFound;
          state_d  = StDone;
        end else begin
          r_req   = 1'b1;
          state_d = StDelEnt;
        end
      end

      StDelEnt: begin
        e_req     = 1'b1;
        e_addr    = VecW'(r_rdata.entry);
        ent_idx_d = VecW'(r_rdata.entry);
        state_d   = StDelChk;
      end

      // The last rule of a prefix takes it out of the pending trie
      StDelChk: begin
        ent_d   = e_rdata;
        fresh_d = 1'b0;
        state_d = (e_rdata.refs == RefW'(1)) ? StTrieReq : StDelWr;
      end

      // An entry born in this batch is unknown to the live version and is free at once
      StDelWr: begin
        e_req         = 1'b1;
        e_we          = 1'b1;
        e_addr        = ent_idx_q;
        e_wdata       = ent_q;
        e_wdata.refs  = ent_q.refs - 1'b1;
        e_wdata.alloc = !(ent_q.born && ent_q.refs == RefW'(1));
        r_req         = 1'b1;
        r_we          = 1'b1;
        r_wdata.dirty = 1'b1;
        r_wdata.entry = VecIdxW'(ent_idx_q);
        mask_clr_o    = 1'b1;
        status_d      = StatusOk;
        state_d       = StDone;
      end

      // RECLAIM
      // Bits of rules that are not live are cleared from every vector, entries without rules are
      // freed, and deleted rule indices become free.
      StRcRd: begin
        if (tbl_free_i) begin
          tb_req  = 1'b1;
          e_req   = tbl_q == TblVec;
          r_req   = tbl_q == TblQid;
          r_addr  = RuleW'(idx_q);
          state_d = StRcCap;
        end
      end

      StRcCap: begin
        word_d = tb_rdata & live_mask_i;
        if (tbl_q == TblVec) begin
          e_req         = 1'b1;
          e_we          = 1'b1;
          e_wdata       = e_rdata;
          e_wdata.alloc = e_rdata.alloc && e_rdata.refs != '0;
          e_wdata.born  = 1'b0;
          if (idx_q == '0) begin
            rc_top_d = '0;
          end
          if (e_wdata.alloc) begin
            rc_top_d = (VecW + 1)'(idx_q) + 1'b1;
          end
        end
        if (tbl_q == TblQid) begin
          r_req         = 1'b1;
          r_we          = 1'b1;
          r_addr        = RuleW'(idx_q);
          r_wdata       = r_rdata;
          r_wdata.dirty = 1'b0;
        end
        state_d = StRcWr;
      end

      StRcWr: begin
        if (tbl_free_i) begin
          tb_req = 1'b1;
          tb_we  = 1'b1;
          idx_d  = idx_q + 1'b1;
          if (idx_q == pass_last) begin
            idx_d = '0;
            unique case (tbl_q)
              TblVec: begin
                tbl_d = TblQid;
                top_d = rc_top_q;
              end
              TblQid: tbl_d = TblPid;
              default: begin
                mask_copy_o = 1'b1;
                state_d     = StRcEnd;
              end
            endcase
          end
          if (idx_q != pass_last || tbl_q != TblPid) begin
            state_d = StRcRd;
          end
        end
      end

      StRcEnd: begin
        if (trie_rc_d) begin
          reclaim_done_o = 1'b1;
          trie_rc_d      = 1'b0;
          state_d        = StIdle;
        end
      end

      StDone: begin
        done_valid_o = 1'b1;
        state_d      = StIdle;
      end

      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= StInit;
      idx_q     <= '0;
      tbl_q     <= TblVec;
      undo_q    <= 1'b0;
      match_v_q <= 1'b0;
      free_v_q  <= 1'b0;
      fresh_q   <= 1'b0;
      status_q  <= StatusOk;
      trie_rc_q <= 1'b0;
      top_q     <= '0;
      rc_top_q  <= '0;
    end else begin
      state_q   <= state_d;
      idx_q     <= idx_d;
      tbl_q     <= tbl_d;
      undo_q    <= undo_d;
      match_v_q <= match_v_d;
      free_v_q  <= free_v_d;
      fresh_q   <= fresh_d;
      status_q  <= status_d;
      trie_rc_q <= trie_rc_d;
      top_q     <= top_d;
      rc_top_q  <= rc_top_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && cmd_valid_i && cmd_ready_o) begin
      cmd_q        <= cmd_i;
      cmd_q.prefix <= cmd_i.prefix & prefix_mask(cmd_i.plen);
    end
    acc_q       <= acc_d;
    word_q      <= word_d;
    cover_q     <= cover_d;
    covering_q  <= covering_d;
    match_idx_q <= match_idx_d;
    free_idx_q  <= free_idx_d;
    ent_q       <= ent_d;
    ent_idx_q   <= ent_idx_d;
  end

  // OUTPUTS
  assign init_busy_o     = state_q == StInit || trie_init_busy_i;
  assign done_status_o   = status_q;
  assign mask_rule_o     = cmd_q.rule;
  assign permit_o        = cmd_q.permit;

  assign trie_cmd_del_o  = cmd_q.del;
  assign trie_cmd_key_o  = cmd_q.del ? ent_q.prefix : cmd_q.prefix;
  assign trie_cmd_len_o  = cmd_q.del ? ent_q.len : cmd_q.plen;
  assign trie_cmd_data_o = ent_idx_q;

  always_comb begin
    vec_req_o   = tb_req && tbl_q == TblVec;
    vec_we_o    = tb_we;
    vec_addr_o  = (state_q == StNewVec) ? ent_idx_q : idx_vec;
    vec_wdata_o = (state_q == StNewVec) ? (acc_q | rule_bit) : word_q;
    qid_req_o   = (tb_req && tbl_q == TblQid) || (init_wr && 32'(idx_q) < NumQidRows);
    qid_we_o    = tb_we || init_wr;
    qid_addr_o  = QidW'(idx_q);
    qid_wdata_o = init_wr ? '0 : direct_wr ? word_d : word_q;
    pid_req_o   = (tb_req && tbl_q == TblPid) || (init_wr && 32'(idx_q) < NumPidRows);
    pid_we_o    = tb_we || init_wr;
    pid_addr_o  = PidW'(idx_q);
    pid_wdata_o = init_wr ? '0 : direct_wr ? word_d : word_q;
  end

  // PRIVATE TABLES
  pna_ram_sp #(
      .Depth(NumVectors),
      .Width(EntryW)
  ) u_entry (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (e_req),
      .we_i   (e_we),
      .addr_i (e_addr),
      .wdata_i(e_wdata),
      .rdata_o(e_rdata)
  );

  pna_ram_sp #(
      .Depth(NumAclRules),
      .Width(RuleEntW)
  ) u_rule (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (r_req),
      .we_i   (r_we),
      .addr_i (r_addr),
      .wdata_i(r_wdata),
      .rdata_o(r_rdata)
  );

  // ASSERTIONS
  `PNA_ASSERT(shared_tables_free, (vec_req_o || qid_req_o || pid_req_o) |-> tbl_free_i)
  `PNA_ASSERT(reclaim_when_idle, reclaim_i |-> state_q == StIdle && !cmd_valid_i)
  `PNA_ASSERT(trie_done_expected, trie_done_valid_i |-> state_q == StTrieWait)
  `PNA_ASSERT(trie_no_duplicate, trie_done_valid_i && !cmd_q.del |-> trie_done_status_i != 2'd1)
  `PNA_ASSERT(trie_delete_found, trie_done_valid_i && cmd_q.del |-> trie_done_status_i != 2'd2)
  `PNA_ASSERT(entry_refs_in_range, state_q == StEntWr && !fresh_q |-> 32'(ent_q.refs) < NumAclRules)
  `PNA_ASSERT(deleted_entry_held, state_q == StDelChk |-> e_rdata.alloc && e_rdata.refs != '0)
  `PNA_ASSERT(one_command_at_a_time, done_valid_o |-> !cmd_ready_o)
  `PNA_ASSERT_KNOWN(cmd_valid_known, cmd_valid_i)
  `PNA_ASSERT_KNOWN(reclaim_known, reclaim_i)

endmodule
