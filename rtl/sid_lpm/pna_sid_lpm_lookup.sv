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

  localparam int unsigned Stages = Levels + 2;  // root entry, node levels, internal words of the last level
  localparam int unsigned LeafBank = Levels + 2;

  if (NodeW != NodeBits || LeafW != LeafBits || RtW != RtBits) begin : g_width_check
    $error("pna_sid_lpm_lookup: word widths do not match the word formats");
  end

  // STAGE REGISTERS
  // Stage s holds the lookup whose root entry (s = 0) or node bank s word is on the read port.
  logic [Stages-1:0]               valid_q;
  logic [Stages-1:0]               alive_q;  // the word is a node on the lookup path
  logic [Stages-1:0]               wmode_q;  // the word is the internal word of the previous node
  logic [Stages-1:0][    KeyW-1:0] key_q;
  logic [Stages-1:0]               best_v_q;
  logic [Stages-1:0][   DataW-1:0] best_d_q;
  logic [Stages-1:0]               leaf_v_q;
  logic [Stages-1:0][   LPtrW-1:0] leaf_base_q;  // leaf block of the bucket
  logic [Stages-1:0][LeafIdxW-1:0] leaf_idx_q;  // first word of the bucket in the block
  logic [Stages-1:0][LeafIdxW-1:0] leaf_idx1_q;  // and the word after it
  logic [Stages-1:0]               leaf_two_q;

  logic [Stages-1:0]               valid_d;
  logic [Stages-1:0]               alive_d;
  logic [Stages-1:0]               wmode_d;
  logic [Stages-1:0][    KeyW-1:0] key_d;
  logic [Stages-1:0]               best_v_d;
  logic [Stages-1:0][   DataW-1:0] best_d_d;
  logic [Stages-1:0]               leaf_v_d;
  logic [Stages-1:0][   LPtrW-1:0] leaf_base_d;
  logic [Stages-1:0][LeafIdxW-1:0] leaf_idx_d;
  logic [Stages-1:0][LeafIdxW-1:0] leaf_idx1_d;
  logic [Stages-1:0]               leaf_two_d;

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
  assign leaf_idx_d[0]  = '0;
  assign leaf_idx1_d[0] = '0;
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
    leaf_idx_d[1]  = '0;
    leaf_idx1_d[1] = LeafIdxW'(1);
    leaf_two_d[1]  = root.kind == CodeTwo;
  end

  assign node_req_o[1]  = valid_q[0] && root.kind == CodeChild;
  assign node_addr_o[1] = NPtrW'(root.ptr);

  // NODE LEVELS
  for (genvar s = 1; s <= Levels + 1; s++) begin : g_level
    node_t              node;
    intw_t              intw;
    logic  [Stride-1:0] branch;
    logic  [Stride-1:0] prev_branch;
    code_e              code;
    logic  [   Fan-1:0] child_mask;
    logic  [ RankW-1:0] child_rank;
    logic  [ RankW-1:0] child_count;
    logic  [   DataW:0] int_hit;
    logic               go_child;
    logic               go_int;
    logic               at_leaf;

    assign node        = node_t'(node_rdata_i[s][$bits(node_t)-1:0]);
    assign branch      = (s <= Levels) ? level_bits(key_q[s], LevelW'(s)) : '0;
    assign prev_branch = level_bits(key_q[s], LevelW'(s - 1));
    assign code        = code_at(node.hi, node.lo, branch);
    assign child_mask  = node.hi & node.lo;
    assign child_rank  = popcount(child_mask & below(branch));
    assign child_count = popcount(child_mask);
    assign intw        = intw_t'(node_rdata_i[s][$bits(intw_t)-1:0]);
    assign int_hit     = int_best(intw.ibm, intw.data, prev_branch);

    // Words before the branch in the leaf block; the second word of a bucket is counted with a
    // carry in beside the first, to keep an increment off the leaf read path.
    logic [RankW-1:0]    ones_below;
    logic [RankW-1:0]    twos_below;
    logic [LeafIdxW-1:0] leaf_first;
    logic [LeafIdxW-1:0] leaf_next;

    assign ones_below = popcount(node.lo & ~node.hi & below(branch));
    assign twos_below = popcount(node.hi & ~node.lo & below(branch));
    assign leaf_first = LeafIdxW'(ones_below) + LeafIdxW'({twos_below, 1'b0});
    assign leaf_next  = LeafIdxW'(ones_below) + LeafIdxW'({twos_below, 1'b1});

    // The last node level has no child banks below it; its branches hold full-length leaves only.
    assign go_child   = valid_q[s] && alive_q[s] && code == CodeChild && s <= Levels;
    assign go_int     = valid_q[s] && alive_q[s] && code != CodeChild && node.iv;
    assign at_leaf    = valid_q[s] && alive_q[s] && (code == CodeOne || code == CodeTwo);

    if (s <= Levels) begin : g_next
      assign node_req_o[s+1]  = go_child || go_int;
      assign node_addr_o[s+1] = node.cptr | NPtrW'(go_child ? child_rank : child_count);

      always_comb begin
        valid_d[s+1]     = valid_q[s];
        alive_d[s+1]     = go_child;
        wmode_d[s+1]     = go_int;
        key_d[s+1]       = key_q[s];
        best_v_d[s+1]    = best_v_q[s];
        best_d_d[s+1]    = best_d_q[s];
        leaf_v_d[s+1]    = leaf_v_q[s];
        leaf_base_d[s+1] = leaf_base_q[s];
        leaf_idx_d[s+1]  = leaf_idx_q[s];
        leaf_idx1_d[s+1] = leaf_idx1_q[s];
        leaf_two_d[s+1]  = leaf_two_q[s];
        if (valid_q[s] && alive_q[s] && node.fbv) begin
          best_v_d[s+1] = 1'b1;
          best_d_d[s+1] = node.fbd;
        end
        if (valid_q[s] && wmode_q[s] && int_hit[DataW]) begin
          best_v_d[s+1] = 1'b1;
          best_d_d[s+1] = int_hit[DataW-1:0];
        end
        if (at_leaf) begin
          leaf_v_d[s+1]    = 1'b1;
          leaf_base_d[s+1] = node.lptr;
          leaf_idx_d[s+1]  = leaf_first;
          leaf_idx1_d[s+1] = leaf_next;
          leaf_two_d[s+1]  = code == CodeTwo;
        end
      end
    end else begin : g_last
      // The last bank holds internal words only; they are read by the leaf stage below
      logic unused_last;
      assign unused_last = ^{go_child, go_int, at_leaf, child_rank, child_count, node, int_hit, leaf_first,
                             leaf_next};
    end

    // Private flags and the tag only matter to updates
    logic unused_flags;
    assign unused_flags = ^{node.cpriv, node.lpriv, node.tag, intw.tag};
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
    best_v_q    <= best_v_d;
    best_d_q    <= best_d_d;
    leaf_v_q    <= leaf_v_d;
    leaf_base_q <= leaf_base_d;
    leaf_idx_q  <= leaf_idx_d;
    leaf_idx1_q <= leaf_idx1_d;
    leaf_two_q  <= leaf_two_d;
  end

  // LEAF READ
  // The leaf banks are read in the cycle of the last node level, from the address that stage produces.
  // A bucket holds one or two consecutive words; word address bit 0 selects the bank.  // Leaf blocks are aligned to their size, so the word index is merged into the block base with an OR.
  logic             read_leaf;
  logic [LPtrW-1:0] read_first;
  logic [LPtrW-1:0] read_second;
  logic             read_two;

  assign read_leaf   = valid_q[Levels] && leaf_v_d[Levels+1];
  assign read_first  = leaf_base_d[Levels+1] | LPtrW'(leaf_idx_d[Levels+1]);
  assign read_second = leaf_base_d[Levels+1] | LPtrW'(leaf_idx1_d[Levels+1]);
  assign read_two    = leaf_two_d[Levels+1];

  assign leaf_addr_o[0] = read_first[0] ? read_second[LPtrW-1:1] : read_first[LPtrW-1:1];
  assign leaf_addr_o[1] = read_first[0] ? read_first[LPtrW-1:1] : read_second[LPtrW-1:1];
  assign leaf_req_o[0]  = read_leaf && (!read_first[0] || read_two);
  assign leaf_req_o[1]  = read_leaf && (read_first[0] || read_two);

  // LEAF MATCH
  // Both words of the bucket are compared with the key; the internal word of the last level is decoded.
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

  assign last_valid = valid_q[Stages-1];
  assign last_key = key_q[Stages-1][KeyW-RootBits-1:0];
  assign last_intw = intw_t'(node_rdata_i[Levels+1][$bits(intw_t)-1:0]);
  assign last_int = int_best(
      last_intw.ibm, last_intw.data, level_bits(key_q[Stages-1], LevelW'(Levels))
  );
  assign first_odd = leaf_base_q[Stages-1][0] | leaf_idx_q[Stages-1][0];
  assign first_word = leaf_t'(leaf_rdata_i[first_odd]);
  assign second_word = leaf_t'(leaf_rdata_i[!first_odd]);
  assign first_hit = leaf_v_q[Stages-1] && leaf_match(first_word.key, first_word.len, last_key);
  assign second_hit = leaf_v_q[Stages-1] && leaf_two_q[Stages-1] && leaf_match(
      second_word.key, second_word.len, last_key
  );
  assign second_longer = second_word.len > first_word.len;

  logic             fin_valid_q;
  logic             fin_best_v_q;
  logic [DataW-1:0] fin_best_d_q;
  logic             fin_first_q;
  logic             fin_second_q;
  logic [DataW-1:0] fin_first_d_q;
  logic [DataW-1:0] fin_second_d_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_valid_q <= 1'b0;
    end else begin
      fin_valid_q <= last_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    fin_best_v_q <= best_v_q[Stages-1];
    fin_best_d_q <= best_d_q[Stages-1];
    if (last_valid && wmode_q[Stages-1] && last_int[DataW]) begin
      fin_best_v_q <= 1'b1;
      fin_best_d_q <= last_int[DataW-1:0];
    end
    fin_first_q    <= first_hit && !(second_hit && second_longer);
    fin_second_q   <= second_hit && (!first_hit || second_longer);
    fin_first_d_q  <= first_word.data;
    fin_second_d_q <= second_word.data;
  end

  // RESULT
  logic             res_valid_q;
  logic             res_hit_q;
  logic [DataW-1:0] res_data_q;
  logic             res_hit_d;
  logic [DataW-1:0] res_data_d;

  assign res_hit_d  = fin_first_q || fin_second_q || fin_best_v_q;
  assign res_data_d = fin_second_q ? fin_second_d_q : fin_first_q ? fin_first_d_q : fin_best_d_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
    end else begin
      res_valid_q <= fin_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    res_hit_q  <= res_hit_d;
    res_data_q <= res_data_d;
  end

  // The root bits of the key and the private flags do not take part in the last stages
  logic unused_final;
  assign unused_final = ^{first_word.tag, second_word.tag, root.priv, last_intw.tag, read_second[0],
                          leaf_idx1_q[Stages-1], leaf_idx1_q[0]};

  assign res_valid_o = res_valid_q;
  assign res_hit_o = res_hit_q;
  assign res_data_o = res_data_q;

  // BANK USE
  // Updates may use a bank only in cycles where no lookup stage can read it; the prediction uses flops only.
  always_comb begin
    busy_o    = '0;
    busy_o[0] = lkup_valid_i;
    busy_o[1] = valid_q[0];
    for (int s = 1; s <= Levels; s++) begin
      busy_o[s+1] = valid_q[s] && alive_q[s];
    end
    busy_o[LeafBank] = valid_q[Levels];
  end

  // ASSERTIONS
  `PNA_ASSERT(lookup_cadence, lkup_valid_i |=> !lkup_valid_i)
  `PNA_ASSERT(node_use_predicted, (node_req_o & ~busy_o[Levels+1:1]) == '0)
  `PNA_ASSERT(leaf_use_predicted, (|leaf_req_o) |-> busy_o[LeafBank])
  `PNA_ASSERT(stage_exclusive, (alive_q & wmode_q) == '0)
  `PNA_ASSERT_KNOWN(lkup_valid_known, lkup_valid_i)

endmodule
