// Word formats and shared functions of the trie banks.
// The including module defines KeyW, RootBits, Stride, Levels, DataW, NPtrW and LPtrW.

localparam int unsigned Fan = 1 << Stride;  // branches per node
localparam int unsigned IntW = Fan - 1;  // internal prefix positions per node
localparam int unsigned RankW = Stride + 1;  // 0 to Fan
localparam int unsigned LeafIdxW = Stride + 2;  // 0 to 2 * Fan
localparam int unsigned LowKeyW = KeyW - RootBits;  // key bits below the root index
localparam int unsigned LeafLenW = $clog2(KeyW - RootBits + 1);
localparam int unsigned PtrW = (NPtrW > LPtrW) ? NPtrW : LPtrW;
localparam int unsigned ClassW = 3;
localparam int unsigned LenW = $clog2(KeyW + 1);
localparam int unsigned LevelW = $clog2(Levels + 2);

// Branch code, stored as two bit planes {hi, lo}
typedef enum logic [1:0] {
  CodeEmpty = 2'd0,
  CodeOne   = 2'd1,  // bucket of one leaf
  CodeTwo   = 2'd2,  // bucket of two leaves
  CodeChild = 2'd3
} code_e;

// Fields sit above the tag, which is bit 0 of every bank word
typedef struct packed {
  logic [Fan-1:0]   hi;
  logic [Fan-1:0]   lo;
  logic [NPtrW-1:0] cptr;   // child block: children in branch order, then the internal word
  logic [LPtrW-1:0] lptr;   // leaf block: buckets in branch order
  logic             iv;     // internal word present
  logic             fbv;    // best internal prefix of the parent that covers this node
  logic [DataW-1:0] fbd;
  logic             cpriv;  // child block written in the pending batch
  logic             lpriv;  // leaf block written in the pending batch
  logic             tag;    // free block head
} node_t;

typedef struct packed {
  logic [IntW-1:0][DataW-1:0] data;
  logic [IntW-1:0]            ibm;
  logic                       tag;
} intw_t;

// Internal words of strides above 5 are stored as slots of (position, data), as many as fit in a node
// word. The full word would be about four times as wide as a node and set the width of every bank.
localparam int unsigned IntSlots = (Stride > 5) ? ($bits(node_t) - 1) / (1 + Stride + DataW) : 0;
localparam int unsigned IntSlotsW = (IntSlots > 0) ? IntSlots : 1;
localparam int unsigned SlotIdxW = (IntSlotsW > 1) ? $clog2(IntSlotsW) : 1;

typedef struct packed {
  logic [IntSlotsW-1:0]             v;
  logic [IntSlotsW-1:0][Stride-1:0] pos;
  logic [IntSlotsW-1:0][DataW-1:0]  data;
  logic                             tag;
} ints_t;

typedef struct packed {
  logic [LowKeyW-1:0]  key;   // prefix bits below the root, zero past the length
  logic [LeafLenW-1:0] len;   // prefix length minus the root bits
  logic [DataW-1:0]    data;
  logic                tag;
} leaf_t;

typedef struct packed {
  logic              next_v;
  logic [PtrW-1:0]   next;
  logic              prev_v;
  logic [PtrW-1:0]   prev;
  logic [ClassW-1:0] cls;
  logic              tag;
} free_t;

typedef struct packed {
  code_e           kind;
  logic [PtrW-1:0] ptr;
  logic            priv;
} rt_t;

// Prefix record inside the update engine; key bits past len are zero
typedef struct packed {
  logic [KeyW-1:0]  key;
  logic [LenW-1:0]  len;
  logic [DataW-1:0] data;
} pfx_t;

// Bank word widths; sub-modules receive them as parameters and check them against these.
// Not every module that includes the formats needs every width.
/* verilator lint_off UNUSEDPARAM */
localparam int unsigned IntStoreW = (IntSlots > 0) ? $bits(ints_t) : $bits(intw_t);
localparam int unsigned NodeBits = ($bits(node_t) > IntStoreW) ? $bits(node_t) : IntStoreW;
localparam int unsigned LeafBits = $bits(leaf_t);
localparam int unsigned RtBits = $bits(rt_t);
/* verilator lint_on UNUSEDPARAM */

// FUNCTIONS
function automatic logic [Fan-1:0] below(input logic [Stride-1:0] b);
  below = ~({Fan{1'b1}} << b);
endfunction

// Balanced adder tree
function automatic logic [RankW-1:0] popcount(input logic [Fan-1:0] v);
  logic [Fan-1:0][RankW-1:0] sum;
  for (int i = 0; i < Fan; i++) begin
    sum[i] = RankW'(v[i]);
  end
  for (int w = Fan / 2; w >= 1; w = w / 2) begin
    for (int i = 0; i < w; i++) begin
      sum[i] = RankW'(sum[2*i] + sum[2*i+1]);
    end
  end
  popcount = sum[0];
endfunction

function automatic code_e code_at(input logic [Fan-1:0] hi, input logic [Fan-1:0] lo,
                                  input logic [Stride-1:0] b);
  code_at = code_e'({hi[b], lo[b]});
endfunction

function automatic logic [LeafIdxW-1:0] leaf_rank(
    input logic [Fan-1:0] hi, input logic [Fan-1:0] lo, input logic [Fan-1:0] mask);
  leaf_rank = LeafIdxW'(popcount(lo & ~hi & mask)) + LeafIdxW'({popcount(hi & ~lo & mask), 1'b0});
endfunction

// Block class: smallest power of two holding n words
function automatic logic [ClassW-1:0] class_of(input logic [LeafIdxW-1:0] n);
  class_of = '0;
  for (int c = 0; c < 7; c++) begin
    if (32'(n) > (32'd1 << c)) begin
      class_of = ClassW'(c + 1);
    end
  end
endfunction

// Key bits that select the branch of a node at level k (levels count from 1)
// A mux of fixed slices rather than a shifter, since the level is a register in the update engine
function automatic logic [Stride-1:0] level_bits(input logic [KeyW-1:0] key,
                                                 input logic [LevelW-1:0] k);
  level_bits = '0;
  for (int j = 1; j <= Levels; j++) begin
    if (32'(k) == j) begin
      level_bits = key[KeyW-RootBits-Stride*(j-1)-1-:Stride];
    end
  end
endfunction

function automatic logic [LenW-1:0] level_depth(input logic [LevelW-1:0] k);
  level_depth = LenW'(RootBits + Stride * (32'(k) - 1));
endfunction

// Position of an internal prefix of l bits (0 to Stride-1) inside a node
function automatic logic [Stride-1:0] int_pos(input logic [Stride-1:0] l,
                                              input logic [Stride-1:0] bits);
  int_pos = Stride'((32'd1 << l) - 1) + bits;
endfunction

// Longest internal prefix of a node that covers branch b
function automatic logic [DataW:0] int_best(
    input logic [IntW-1:0] ibm, input logic [IntW-1:0][DataW-1:0] data, input logic [Stride-1:0] b);
  logic [Stride-1:0] pos;
  int_best = '0;
  for (int l = 0; l < Stride; l++) begin
    pos = int_pos(Stride'(l), Stride'(b >> (Stride - l)));
    if (ibm[pos]) begin
      int_best = {1'b1, data[pos]};
    end
  end
endfunction

// Stored form of an internal word; the update engine checks that the prefixes fit the slots.
// Ranks are counted per block of eight positions, which keeps the adder chain short.
function automatic logic [IntStoreW-1:0] int_pack(input intw_t w);
  ints_t                        packed_word;
  logic  [  Fan-1:0]            set_bits;
  logic  [Fan/8-1:0][RankW-1:0] block_count;
  logic  [Fan/8-1:0][RankW-1:0] block_base;
  logic  [RankW-1:0]            rank;
  if (IntSlots == 0) begin
    return IntStoreW'(w);
  end
  set_bits = {1'b0, w.ibm};
  for (int blk = 0; blk < Fan / 8; blk++) begin
    block_count[blk] = '0;
    for (int i = 0; i < 8; i++) begin
      block_count[blk] = block_count[blk] + RankW'(set_bits[blk*8+i]);
    end
  end
  block_base[0] = '0;
  for (int blk = 1; blk < Fan / 8; blk++) begin
    block_base[blk] = block_base[blk-1] + block_count[blk-1];
  end
  packed_word = '0;
  for (int p = 0; p < IntW; p++) begin
    rank = block_base[p/8];
    for (int i = 0; i < p % 8; i++) begin
      rank = rank + RankW'(set_bits[(p/8)*8+i]);
    end
    if (set_bits[p] && 32'(rank) < IntSlotsW) begin
      packed_word.v[SlotIdxW'(rank)]    = 1'b1;
      packed_word.pos[SlotIdxW'(rank)]  = Stride'(p);
      packed_word.data[SlotIdxW'(rank)] = w.data[p];
    end
  end
  packed_word.tag = w.tag;
  return IntStoreW'(packed_word);
endfunction

function automatic intw_t int_unpack(input logic [IntStoreW-1:0] raw);
  intw_t w;
  ints_t packed_word;
  if (IntSlots == 0) begin
    return intw_t'($bits(intw_t)'(raw));
  end
  packed_word = ints_t'($bits(ints_t)'(raw));
  w = '0;
  for (int k = 0; k < IntSlotsW; k++) begin
    if (packed_word.v[k]) begin
      w.ibm[packed_word.pos[k]]  = 1'b1;
      w.data[packed_word.pos[k]] = packed_word.data[k];
    end
  end
  w.tag = packed_word.tag;
  return w;
endfunction

// Longest internal prefix covering branch b, straight from the stored word; the tag plays no part
/* verilator lint_off UNUSEDSIGNAL */
function automatic logic [DataW:0] int_best_raw(input logic [IntStoreW-1:0] raw,
                                                input logic [Stride-1:0] b);
  intw_t              w;
  ints_t              packed_word;
  logic  [Stride-1:0] pos;
  if (IntSlots == 0) begin
    w = int_unpack(raw);
    return int_best(w.ibm, w.data, b);
  end
  packed_word  = ints_t'($bits(ints_t)'(raw));
  int_best_raw = '0;
  for (int l = 0; l < Stride; l++) begin
    pos = int_pos(Stride'(l), Stride'(b >> (Stride - l)));
    for (int k = 0; k < IntSlotsW; k++) begin
      if (packed_word.v[k] && packed_word.pos[k] == pos) begin
        int_best_raw = {1'b1, packed_word.data[k]};
      end
    end
  end
endfunction
/* verilator lint_on UNUSEDSIGNAL */

// Prefix bits of a leaf, from the top of the key bits below the root
function automatic logic [LowKeyW-1:0] leaf_mask(input logic [LeafLenW-1:0] llen);
  leaf_mask = ~({LowKeyW{1'b1}} >> llen);
endfunction

// Only the key bits below the root take part; the root entry already matched the others
function automatic logic leaf_match(input logic [LowKeyW-1:0] lkey, input logic [LeafLenW-1:0] llen,
                                    input logic [LowKeyW-1:0] low_key);
  leaf_match = ((low_key ^ lkey) & leaf_mask(llen)) == '0;
endfunction

function automatic leaf_t leaf_pack(input logic [LowKeyW-1:0] low_key, input logic [LenW-1:0] len,
                                    input logic [DataW-1:0] data);
  leaf_t w;
  w.key  = low_key;
  w.len  = LeafLenW'(len - LenW'(RootBits));
  w.data = data;
  w.tag  = 1'b0;
  return w;
endfunction

// The root bits are not stored in a leaf; the caller supplies them
function automatic pfx_t leaf_unpack(input logic [LowKeyW-1:0] lkey,
                                     input logic [LeafLenW-1:0] llen, input logic [DataW-1:0] data,
                                     input logic [RootBits-1:0] top);
  pfx_t p;
  p.key  = {top, lkey};
  p.len  = LenW'(llen) + LenW'(RootBits);
  p.data = data;
  return p;
endfunction
