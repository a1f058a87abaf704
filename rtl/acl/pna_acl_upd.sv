// Rule updates, reclaim and initialization of the ACL tables.
module pna_acl_upd
  import pna_pkg::*;
  import pna_acl_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_busy_o,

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

    // Table rows, accessed only while tbl_free_i is high
    input  logic                                    tbl_free_i,
    output logic [       QidW-1:0]                  row_o,
    output logic                                    we_o,
    output logic                                    qid_req_o,
    output logic [NumAclRules-1:0]                  qid_wdata_o,
    input  logic [NumAclRules-1:0]                  qid_rdata_i,
    output logic [   NumShort-1:0]                  short_req_o,
    output logic [   NumShort-1:0][NumAclRules-1:0] short_wdata_o,
    input  logic [   NumShort-1:0][NumAclRules-1:0] short_rdata_i
);

  `include "pna_assert.svh"

  if (NumPidRows != ChunkRows || GroupTables * ShortGroups < NumShort) begin : g_param_check
    $error("pna_acl_upd: the pid and chunk tables must share one depth and fit the groups");
  end

  function automatic logic [LocFuncW-1:0] prefix_mask(input logic [PlenW-1:0] len);
    return ~({LocFuncW{1'b1}} >> len);
  endfunction

  function automatic logic [NumAclRules-1:0] set_rule_bit(input logic [NumAclRules-1:0] row,
                                                          input logic [NumAclRules-1:0] rule_bit,
                                                          input logic member);
    return (row & ~rule_bit) | (member ? rule_bit : '0);
  endfunction

  // REGISTERS
  acl_state_e state_q, state_d;
  pna_acl_cmd_t cmd_q;
  pna_status_e status_q, status_d;
  logic [QidW-1:0] row_q, row_d;
  logic [NumAclRules-1:0] waiting_q, waiting_d;  // deleted rules, free after the next reclaim
  logic reclaim_done_q;

  // Row under rewrite: membership of the row in the rule, and the rewritten rows waiting for a
  // free cycle
  logic qid_in_q;
  logic [GroupTables-1:0] slot_in_q;
  logic [NumAclRules-1:0] qid_word_q;
  logic [GroupTables-1:0][NumAclRules-1:0] slot_word_q;

  // ROW MEMBERSHIP
  logic [NumAclRules-1:0] rule_bit;
  logic [LocFuncW-1:0] pmask;
  logic [GroupW-1:0] group;
  logic [ShortRowW-1:0] short_row;
  logic [NumShort-1:0] short_in;
  logic qid_in;
  logic [GroupTables-1:0] slot_in;

  assign rule_bit = NumAclRules'(1) << cmd_q.rule;
  assign pmask = prefix_mask(cmd_q.plen);
  assign group = row_q[QidW-1-:GroupW];
  assign short_row = row_q[ShortRowW-1:0];
  assign qid_in = row_q >= cmd_q.qid_lo && row_q <= cmd_q.qid_hi;

  always_comb begin
    for (int unsigned k = 0; k < NumChunks; k++) begin
      short_in[k] = ((short_row ^ src_chunk(cmd_q.prefix, k)) & src_chunk(pmask, k)) == '0;
    end
    short_in[ShortPid] = short_row >= cmd_q.pid_lo && short_row <= cmd_q.pid_hi;
  end

  // Tables of the current group, by slot
  logic [GroupTables-1:0][NumAclRules-1:0] slot_rdata;

  always_comb begin
    slot_in    = '0;
    slot_rdata = '0;
    for (int unsigned g = 0; g < ShortGroups; g++) begin
      for (int unsigned s = 0; s < GroupTables; s++) begin
        if (group == GroupW'(g) && g * GroupTables + s < NumShort) begin
          slot_in[s]    = short_in[g*GroupTables+s];
          slot_rdata[s] = short_rdata_i[g*GroupTables+s];
        end
      end
    end
  end

  // Rewritten rows, straight from the table outputs
  logic [NumAclRules-1:0] qid_new;
  logic [GroupTables-1:0][NumAclRules-1:0] slot_new;

  always_comb begin
    qid_new = set_rule_bit(qid_rdata_i, rule_bit, qid_in_q);
    for (int unsigned s = 0; s < GroupTables; s++) begin
      slot_new[s] = set_rule_bit(slot_rdata[s], rule_bit, slot_in_q[s]);
    end
  end

  // SEQUENCER
  logic rule_busy;
  logic row_last;
  logic access;  // the tables are read or written in this cycle

  assign rule_busy = live_mask_i[cmd_q.rule] || pend_mask_i[cmd_q.rule] || waiting_q[cmd_q.rule];
  assign row_last  = row_q == QidW'(NumQidRows - 1);

  always_comb begin
    state_d      = state_q;
    status_d     = status_q;
    row_d        = row_q;
    waiting_d    = waiting_q;

    access       = 1'b0;
    we_o         = 1'b0;
    cmd_ready_o  = 1'b0;
    done_valid_o = 1'b0;
    mask_set_o   = 1'b0;
    mask_clr_o   = 1'b0;
    mask_copy_o  = 1'b0;
    permit_we_o  = 1'b0;

    unique case (state_q)
      // Every row of every table starts empty
      StInit: begin
        if (tbl_free_i) begin
          access = 1'b1;
          we_o   = 1'b1;
          row_d  = row_q + 1'b1;
          if (row_last) begin
            state_d = StIdle;
          end
        end
      end

      StIdle: begin
        cmd_ready_o = 1'b1;
        if (!reclaim_i && cmd_valid_i) begin
          state_d = cmd_i.del ? StDelCheck : StAddCheck;
        end
      end

      // ADD
      StAddCheck: begin
        if (rule_busy) begin
          status_d = StatusIndexBusy;
          state_d  = StDone;
        end else begin
          row_d   = '0;
          state_d = StRowRead;
        end
      end

      StRowRead: begin
        if (tbl_free_i) begin
          access  = 1'b1;
          state_d = StRowWrite;
        end
      end

      // The rows go back at once when the lookups leave this cycle free, else from the registers
      StRowWrite: begin
        state_d = StRowHold;
        if (tbl_free_i) begin
          access  = 1'b1;
          we_o    = 1'b1;
          row_d   = row_q + 1'b1;
          state_d = StRowRead;
        end
      end

      StRowHold: begin
        if (tbl_free_i) begin
          access  = 1'b1;
          we_o    = 1'b1;
          row_d   = row_q + 1'b1;
          state_d = StRowRead;
        end
      end

      // DELETE
      StDelCheck: begin
        if (pend_mask_i[cmd_q.rule]) begin
          mask_clr_o            = 1'b1;
          waiting_d[cmd_q.rule] = 1'b1;
          status_d              = StatusOk;
        end else begin
          status_d = StatusNotFound;
        end
        state_d = StDone;
      end

      StDone: begin
        done_valid_o = 1'b1;
        state_d      = StIdle;
      end

      default: state_d = StIdle;
    endcase

    // The reclaim takes effect in the cycle after its request, from the flop that answers it, to keep
    // the port off the enables of the masks and the waiting rules. A command taken in that cycle
    // reads the masks one cycle later still.
    if (reclaim_done_q) begin
      waiting_d   = '0;
      mask_copy_o = 1'b1;
    end

    // The last row write makes the rule pending
    if (state_q inside {StRowWrite, StRowHold} && we_o && row_last) begin
      mask_set_o  = 1'b1;
      permit_we_o = 1'b1;
      status_d    = StatusOk;
      state_d     = StDone;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StInit;
      status_q       <= StatusOk;
      row_q          <= '0;
      waiting_q      <= '0;
      reclaim_done_q <= 1'b0;
    end else begin
      state_q        <= state_d;
      status_q       <= status_d;
      row_q          <= row_d;
      waiting_q      <= waiting_d;
      reclaim_done_q <= reclaim_i && state_q == StIdle;
    end
  end

  always_ff @(posedge clk_i) begin
    // Loaded in every idle cycle, so that the valid does not reach the enable
    if (state_q == StIdle) begin
      cmd_q <= cmd_i;
    end
    if (state_q == StRowRead) begin
      qid_in_q  <= qid_in;
      slot_in_q <= slot_in;
    end
    if (state_q == StRowWrite) begin
      qid_word_q  <= qid_new;
      slot_word_q <= slot_new;
    end
  end

  // The command is decoded at its handshake
  logic unused_del;
  assign unused_del     = cmd_q.del;

  // OUTPUTS
  assign init_busy_o    = state_q == StInit;
  assign done_status_o  = status_q;
  assign mask_rule_o    = cmd_q.rule;
  assign permit_o       = cmd_q.permit;
  assign reclaim_done_o = reclaim_done_q;
  assign row_o          = row_q;

  logic [NumAclRules-1:0] qid_wdata;
  logic [GroupTables-1:0][NumAclRules-1:0] slot_wdata;

  always_comb begin
    qid_wdata  = qid_word_q;
    slot_wdata = slot_word_q;
    if (state_q == StInit) begin
      qid_wdata  = '0;
      slot_wdata = '0;
    end else if (state_q == StRowWrite) begin
      qid_wdata  = qid_new;
      slot_wdata = slot_new;
    end
  end

  assign qid_req_o   = access;
  assign qid_wdata_o = qid_wdata;

  for (genvar j = 0; j < NumShort; j++) begin : g_short
    localparam int unsigned GroupIdx = j / GroupTables;
    localparam int unsigned SlotIdx = j % GroupTables;

    assign short_req_o[j] = access && (state_q == StInit ? group == '0 : group == GroupW'(GroupIdx));
    assign short_wdata_o[j] = slot_wdata[SlotIdx];

    // A 64-row table is written in the first 64 steps of the reset walk, and is otherwise taken only
    // in the 64 steps of its own group
    `PNA_ASSERT(short_rows_in_range,
                short_req_o[j] |-> (state_q == StInit) ? 32'(row_q) < ChunkRows :
                group == GroupW'(GroupIdx))
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [QidW-1:0] read_row_q;

  always_ff @(posedge clk_i) begin
    if (access && !we_o) begin
      read_row_q <= row_q;
    end
  end

  `PNA_ASSERT(write_after_read, we_o && state_q != StInit |-> row_q == read_row_q)
`endif
  `PNA_ASSERT(rows_in_free_cycle, (qid_req_o || (|short_req_o)) |-> tbl_free_i)
  `PNA_ASSERT(rule_free_on_add, mask_set_o |-> !rule_busy)
  `PNA_ASSERT(waiting_not_pending,
              state_q inside {StAddCheck, StDelCheck} |-> (waiting_q & pend_mask_i) == '0)
  `PNA_ASSERT(reclaim_when_idle, reclaim_i |-> state_q == StIdle && !cmd_valid_i)
  `PNA_ASSERT(delete_held, mask_clr_o |=> waiting_q[$past(mask_rule_o)])
  `PNA_ASSERT(one_command_at_a_time, done_valid_o |-> !cmd_ready_o)
  `PNA_ASSERT_KNOWN(cmd_valid_known, cmd_valid_i)
  `PNA_ASSERT_KNOWN(reclaim_known, reclaim_i)

  // ---------------------------------------------------------------------------
  // VERSION CHECKS
  // ---------------------------------------------------------------------------
  // An add rewrites the table rows of a rule that no version names and no delete holds, and a
  // rewritten row differs from the row read only in that rule's bit (the tbl_version proof).
  `PNA_ASSERT(
      rewrite_free_rule,
      (state_q inside {StRowRead, StRowWrite, StRowHold}) |-> (!live_mask_i[cmd_q.rule] && !pend_mask_i[cmd_q.rule] && !waiting_q[cmd_q.rule]))
  `PNA_ASSERT(
      rewrite_one_bit,
      (state_q == StRowWrite) |-> ((((qid_wdata_o ^ qid_rdata_i) & ~rule_bit) == '0) && (((slot_wdata ^ slot_rdata) & {GroupTables{~rule_bit}}) == '0)))

endmodule
