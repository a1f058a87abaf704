// Lookup pipeline of the trie: one bank per level, one lookup every two cycles.
module pna_sid_lpm_lookup #(
    parameter  int unsigned KeyW     = 64,
    parameter  int unsigned RootBits = 9,
    parameter  int unsigned Stride   = 5,
    parameter  int unsigned Levels   = 11,
    parameter  int unsigned DataW    = 2,
    parameter  int unsigned NPtrW    = 10,
    parameter  int unsigned LPtrW    = 13,
    parameter  int unsigned NodeW    = 94,
    parameter  int unsigned LeafW    = 64,
    parameter  int unsigned RtW      = 16,
    localparam int unsigned Banks    = Levels + 3  // root table, node banks, leaf banks
) (
    input logic clk_i,
    input logic rst_ni,

    input logic            lkup_valid_i,
    input logic [KeyW-1:0] lkup_key_i,
    input logic            lkup_ver_i,

    output logic                         rt_req_o,
    output logic [RootBits:0]            rt_addr_o,
    input  logic [   RtW-1:0]            rt_rdata_i,
    output logic [Levels+1:1]            node_req_o,
    output logic [Levels+1:1][NPtrW-1:0] node_addr_o,
    input  logic [Levels+1:1][NodeW-1:0] node_rdata_i,
    output logic [       1:0]            leaf_req_o,
    output logic [       1:0][LPtrW-2:0] leaf_addr_o,
    input  logic [       1:0][LeafW-1:0] leaf_rdata_i,

    output logic [Banks-1:0] busy_o,

    output logic             res_valid_o,
    output logic             res_hit_o,
    output logic [DataW-1:0] res_data_o
);

  `include "pna_assert.svh"
  `include "pna_sid_lpm_types.svh"

  // Stage s holds the lookup whose root entry (s = 0) or node of level s is on the read port, then the
  // addresses of the last reads (Tail) and their words (Match).
  localparam int unsigned Tail = Levels + 1;
  localparam int unsigned Match = Levels + 2;
  localparam int unsigned Stages = Levels + 3;
  localparam int unsigned LeafBank = Levels + 2;

  if (NodeW != NodeBits || LeafW != LeafBits || RtW != RtBits) begin : g_width_check
    $error("pna_sid_lpm_lookup: word widths do not match the word formats");
  end

  // STAGE REGISTERS
  logic [Stages-1:0]            valid_q;
  logic [Stages-1:0]            alive_q;  // the word is a node on the lookup path
  logic [Stages-1:0]            wmode_q;  // the word is the internal word of the previous node
  logic [Stages-1:0][ KeyW-1:0] key_q;
  logic [Stages-1:0][  Fan-1:0] below_q;  // branches below the key's branch at this level
  logic [Stages-1:0]            best_v_q;
  logic [Stages-1:0][DataW-1:0] best_d_q;
  logic [Stages-1:0]            leaf_v_q;
  logic [Stages-1:0][LPtrW-1:0] leaf_base_q;  // leaf block of the bucket
  logic [Stages-1:0][RankW-1:0] leaf_ones_q;  // buckets of one leaf before it in the block
  logic [Stages-1:0][RankW-1:0] leaf_twos_q;  // and buckets of two
  logic [Stages-1:0]            leaf_two_q;

  logic [Stages-1:0]            valid_d;
  logic [Stages-1:0]            alive_d;
  logic [Stages-1:0]            wmode_d;
  logic [Stages-1:0][ KeyW-1:0] key_d;
  logic [Stages-1:0][  Fan-1:0] below_d;
  logic [Stages-1:0]            best_v_d;
  logic [Stages-1:0][DataW-1:0] best_d_d;
  logic [Stages-1:0]            leaf_v_d;
  logic [Stages-1:0][LPtrW-1:0] leaf_base_d;
  logic [Stages-1:0][RankW-1:0] leaf_ones_d;
  logic [Stages-1:0][RankW-1:0] leaf_twos_d;
  logic [Stages-1:0]            leaf_two_d;

  // The branch masks are decoded one stage ahead from the key, so that only the node word is late
  for (genvar s = 0; s < Stages; s++) begin : g_below
    if (s >= 1 && s <= Levels) begin : g_level
      assign below_d[s] = below(level_bits(key_d[s], LevelW'(s)));
    end else begin : g_none
      assign below_d[s] = '0;
    end
  end

  // ROOT TABLE READ
  assign rt_req_o       = lkup_valid_i;
  assign rt_addr_o      = {lkup_ver_i, lkup_key_i[KeyW-1-:RootBits]};

  assign valid_d[0]     = lkup_valid_i;
  assign alive_d[0]     = 1'b1;
  assign wmode_d[0]     = 1'b0;
  assign key_d[0]       = lkup_key_i;
  assign best_v_d[0]    = 1'b0;
  assign best_d_d[0]    = '0;
  assign leaf_v_d[0]    = 1'b0;
  assign leaf_base_d[0] = '0;
  assign leaf_ones_d[0] = '0;
  assign leaf_twos_d[0] = '0;
  assign leaf_two_d[0]  = 1'b0;

  // ROOT ENTRY
  rt_t root;
  assign root = rt_t'(rt_rdata_i);

  always_comb begin
    valid_d[1]     = valid_q[0];
    alive_d[1]     = valid_q[0] && root.kind == CodeChild;
    wmode_d[1]     = 1'b0;
    key_d[1]       = key_q[0];
    best_v_d[1]    = 1'b0;
    best_d_d[1]    = '0;
    leaf_v_d[1]    = valid_q[0] && (root.kind == CodeOne || root.kind == CodeTwo);
    leaf_base_d[1] = LPtrW'(root.ptr);
    leaf_ones_d[1] = '0;
    leaf_twos_d[1] = '0;
    leaf_two_d[1]  = root.kind == CodeTwo;
  end

  assign node_req_o[1]  = valid_q[0] && root.kind == CodeChild;
  assign node_addr_o[1] = NPtrW'(root.ptr);

  // NODE LEVELS
  // The child address is the one path from a bank to the next bank's address in one cycle: the child
  // rank and the child count are counted side by side from the node word and the pre-decoded mask,
  // and the internal word takes the count when the branch holds no child.
  node_t [Levels:1] node;
  logic [Levels:1] go_child;
  logic [Levels:1] go_int;
  logic [Levels:1] at_leaf;
  logic [Levels:1][RankW-1:0] ones_below;
  logic [Levels:1][RankW-1:0] twos_below;
  logic [Levels:1][NPtrW-1:0] child_addr;

  for (genvar s = 1; s <= Levels; s++) begin : g_level
    intw_t              intw;
    logic  [Stride-1:0] branch;
    logic  [Stride-1:0] prev_branch;
    code_e              code;
    logic  [   Fan-1:0] child_mask;
    logic  [ RankW-1:0] child_rank;
    logic  [ RankW-1:0] child_count;
    logic  [   DataW:0] int_hit;

    assign node[s]       = node_t'(node_rdata_i[s][$bits(node_t)-1:0]);
    assign branch        = level_bits(key_q[s], LevelW'(s));
    assign prev_branch   = level_bits(key_q[s], LevelW'(s - 1));
    assign code          = code_at(node[s].hi, node[s].lo, branch);
    assign child_mask    = node[s].hi & node[s].lo;
    assign child_rank    = popcount(child_mask & below_q[s]);
    assign child_count   = popcount(child_mask);
    assign intw          = intw_t'(node_rdata_i[s][$bits(intw_t)-1:0]);
    assign int_hit       = int_best(intw.ibm, intw.data, prev_branch);

    // The bucket position is added up at the tail, off the bank to bank path
    assign ones_below[s] = popcount(node[s].lo & ~node[s].hi & below_q[s]);
    assign twos_below[s] = popcount(node[s].hi & ~node[s].lo & below_q[s]);

    // The last node level has no child banks below it; its branches hold full-length leaves only.
    assign go_child[s]   = valid_q[s] && alive_q[s] && code == CodeChild && s < Levels;
    assign go_int[s]     = valid_q[s] && alive_q[s] && code != CodeChild && node[s].iv;
    assign at_leaf[s]    = valid_q[s] && alive_q[s] && (code == CodeOne || code == CodeTwo);
    assign child_addr[s] = node[s].cptr | NPtrW'(go_child[s] ? child_rank : child_count);

    always_comb begin
      valid_d[s+1]     = valid_q[s];
      alive_d[s+1]     = go_child[s];
      wmode_d[s+1]     = go_int[s];
      key_d[s+1]       = key_q[s];
      best_v_d[s+1]    = best_v_q[s];
      best_d_d[s+1]    = best_d_q[s];
      leaf_v_d[s+1]    = leaf_v_q[s];
      leaf_base_d[s+1] = leaf_base_q[s];
      leaf_ones_d[s+1] = leaf_ones_q[s];
      leaf_twos_d[s+1] = leaf_twos_q[s];
      leaf_two_d[s+1]  = leaf_two_q[s];
      if (valid_q[s] && alive_q[s] && node[s].fbv) begin
        best_v_d[s+1] = 1'b1;
        best_d_d[s+1] = node[s].fbd;
      end
      if (valid_q[s] && wmode_q[s] && int_hit[DataW]) begin
        best_v_d[s+1] = 1'b1;
        best_d_d[s+1] = int_hit[DataW-1:0];
      end
      if (at_leaf[s]) begin
        leaf_v_d[s+1]    = 1'b1;
        leaf_base_d[s+1] = node[s].lptr;
        leaf_ones_d[s+1] = ones_below[s];
        leaf_twos_d[s+1] = twos_below[s];
        leaf_two_d[s+1]  = code == CodeTwo;
      end
    end

    if (s < Levels) begin : g_next
      assign node_req_o[s+1]  = go_child[s] || go_int[s];
      assign node_addr_o[s+1] = child_addr[s];
    end

    // Private flags and the tag only matter to updates
    logic unused_flags;
    assign unused_flags = ^{node[s].cpriv, node[s].lpriv, node[s].tag, intw.tag};
  end

  // TAIL
  // The internal word of a level-11 node is addressed from a register, and the leaf bucket from the
  // stage registers, which keeps the last node bank off the leaf and internal-word banks.
  // A bucket holds one or two consecutive words; word address bit 0 selects the bank. Leaf blocks are
  // aligned to their size, so the word index is merged into the block base with an OR.
  logic                int_rd_q;
  logic [   NPtrW-1:0] int_addr_q;
  logic                read_leaf;
  logic [LeafIdxW-1:0] tail_first;
  logic [LeafIdxW-1:0] tail_second;
  logic [   LPtrW-1:0] read_first;
  logic [   LPtrW-1:0] read_second;
  logic                read_two;
  logic                first_odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_rd_q <= 1'b0;
    end else begin
      int_rd_q <= go_int[Levels];
    end
  end

  always_ff @(posedge clk_i) begin
    int_addr_q  <= child_addr[Levels];
    first_odd_q <= read_first[0];
  end

  // The second word of a bucket is counted with a carry in beside the first
  assign tail_first = LeafIdxW'(leaf_ones_q[Tail]) + LeafIdxW'({leaf_twos_q[Tail], 1'b0});
  assign tail_second = LeafIdxW'(leaf_ones_q[Tail]) + LeafIdxW'({leaf_twos_q[Tail], 1'b1});
  assign read_leaf = valid_q[Tail] && leaf_v_q[Tail];
  assign read_first = leaf_base_q[Tail] | LPtrW'(tail_first);
  assign read_second = leaf_base_q[Tail] | LPtrW'(tail_second);
  assign read_two = leaf_two_q[Tail];

  assign node_req_o[Levels+1] = int_rd_q;
  assign node_addr_o[Levels+1] = int_addr_q;
  assign leaf_addr_o[0] = read_first[0] ? read_second[LPtrW-1:1] : read_first[LPtrW-1:1];
  assign leaf_addr_o[1] = read_first[0] ? read_first[LPtrW-1:1] : read_second[LPtrW-1:1];
  assign leaf_req_o[0] = read_leaf && (!read_first[0] || read_two);
  assign leaf_req_o[1] = read_leaf && (read_first[0] || read_two);

  always_comb begin
    valid_d[Match]     = valid_q[Tail];
    alive_d[Match]     = 1'b0;
    wmode_d[Match]     = wmode_q[Tail];
    key_d[Match]       = key_q[Tail];
    best_v_d[Match]    = best_v_q[Tail];
    best_d_d[Match]    = best_d_q[Tail];
    leaf_v_d[Match]    = leaf_v_q[Tail];
    leaf_base_d[Match] = '0;
    leaf_ones_d[Match] = '0;
    leaf_twos_d[Match] = '0;
    leaf_two_d[Match]  = leaf_two_q[Tail];
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      alive_q <= '0;
      wmode_q <= '0;
    end else begin
      valid_q <= valid_d;
      alive_q <= alive_d;
      wmode_q <= wmode_d;
    end
  end

  always_ff @(posedge clk_i) begin
    key_q       <= key_d;
    below_q     <= below_d;
    best_v_q    <= best_v_d;
    best_d_q    <= best_d_d;
    leaf_v_q    <= leaf_v_d;
    leaf_base_q <= leaf_base_d;
    leaf_ones_q <= leaf_ones_d;
    leaf_twos_q <= leaf_twos_d;
    leaf_two_q  <= leaf_two_d;
  end

  // MATCH
  // Both words of the bucket are compared with the key, the internal word of the last level is
  // decoded, and the result is selected, all in one cycle.
  logic                      last_valid;
  intw_t                     last_intw;
  logic  [          DataW:0] last_int;
  logic                      first_odd;
  leaf_t                     first_word;
  leaf_t                     second_word;
  logic                      first_hit;
  logic                      second_hit;
  logic                      second_longer;
  logic  [KeyW-RootBits-1:0] last_key;
  logic                      best_v;
  logic  [        DataW-1:0] best_d;

  assign last_valid = valid_q[Match];
  assign last_key = key_q[Match][KeyW-RootBits-1:0];
  assign last_intw = intw_t'(node_rdata_i[Levels+1][$bits(intw_t)-1:0]);
  assign last_int = int_best(
      last_intw.ibm, last_intw.data, level_bits(key_q[Match], LevelW'(Levels))
  );
  assign first_odd = first_odd_q;
  assign first_word = leaf_t'(leaf_rdata_i[first_odd]);
  assign second_word = leaf_t'(leaf_rdata_i[!first_odd]);
  assign first_hit = leaf_v_q[Match] && leaf_match(first_word.key, first_word.len, last_key);
  assign second_hit = leaf_v_q[Match] && leaf_two_q[Match] && leaf_match(
      second_word.key, second_word.len, last_key
  );
  assign second_longer = second_word.len > first_word.len;

  always_comb begin
    best_v = best_v_q[Match];
    best_d = best_d_q[Match];
    if (wmode_q[Match] && last_int[DataW]) begin
      best_v = 1'b1;
      best_d = last_int[DataW-1:0];
    end
  end

  // RESULT
  logic             res_valid_q;
  logic             res_hit_q;
  logic [DataW-1:0] res_data_q;
  logic             take_first;
  logic             take_second;

  assign take_first  = first_hit && !(second_hit && second_longer);
  assign take_second = second_hit && (!first_hit || second_longer);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
    end else begin
      res_valid_q <= last_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    res_hit_q  <= take_first || take_second || best_v;
    res_data_q <= take_second ? second_word.data : take_first ? first_word.data : best_d;
  end

  // The private flags and tags do not take part, and the stages outside the node levels have no mask
  logic unused_final;
  assign unused_final = ^{first_word.tag, second_word.tag, root.priv, last_intw.tag, read_second[0],
                          below_q[0], below_q[Tail], below_q[Match]};

  assign res_valid_o = res_valid_q;
  assign res_hit_o = res_hit_q;
  assign res_data_o = res_data_q;

  // BANK USE
  // Updates may use a bank only in cycles where no lookup stage can read it; the prediction uses flops only.
  always_comb begin
    busy_o    = '0;
    busy_o[0] = lkup_valid_i;
    busy_o[1] = valid_q[0];
    for (int s = 1; s < Levels; s++) begin
      busy_o[s+1] = valid_q[s] && alive_q[s];
    end
    busy_o[Levels+1] = int_rd_q;
    busy_o[LeafBank] = valid_q[Tail] && leaf_v_q[Tail];
  end

  // ASSERTIONS
  `PNA_ASSERT(lookup_cadence, lkup_valid_i |=> !lkup_valid_i)
  `PNA_ASSERT(node_use_predicted, (node_req_o & ~busy_o[Levels+1:1]) == '0)
  `PNA_ASSERT(leaf_use_predicted, (|leaf_req_o) |-> busy_o[LeafBank])
  `PNA_ASSERT(stage_exclusive, (alive_q & wmode_q) == '0)
  `PNA_ASSERT_KNOWN(lkup_valid_known, lkup_valid_i)

endmodule
