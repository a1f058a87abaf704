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

// Command result, as the update engine reports it
typedef enum logic [1:0] {
  StatOk       = 2'd0,
  StatDup      = 2'd1,
  StatNotFound = 2'd2,
  StatFull     = 2'd3
} stat_e;

// What replaces the branch of the current node in its parent
typedef enum logic [1:0] {
  RepEmpty,
  RepBucket,
  RepNode
} rep_e;

// How a command changes the bottom of its path
typedef enum logic [2:0] {
  RouteReject,    // rejected before any write
  RouteRoot,      // the root entry takes a bucket or becomes empty
  RouteRootNode,  // a full root bucket and the new prefix move into a new node
  RouteInt,       // the internal word of the bottom node changes
  RouteNewNode,   // a full bucket and the new prefix move into a new child node
  RouteBucket,    // a bucket of the bottom node changes
  RouteGather     // the bottom node collapses into a bucket of its parent
} route_e;

// Block rebuild request of a step of the update engine
typedef struct packed {
  logic              leaf;   // rebuild the leaf block, else the child block
  logic [LevelW-1:0] level;  // level of the node that owns the block
  node_t             cur;
  logic [Fan-1:0]    old_hi;
  logic [Fan-1:0]    old_lo;
  logic [Fan-1:0]    new_hi;
  logic [Fan-1:0]    new_lo;
  logic              tgt_v;  // the branch gets new content
  logic [Stride-1:0] tgt;
  logic              wmode;  // the internal word changes
} rebuild_req_t;

// Bank word widths; sub-modules receive them as parameters and check them against these.
// Not every module that includes the formats needs every width.
/* verilator lint_off UNUSEDPARAM */
localparam int unsigned NodeBits = ($bits(node_t) > $bits(intw_t)) ? $bits(node_t) : $bits(intw_t);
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

function automatic leaf_t leaf_word(input pfx_t p);
  return leaf_pack(p.key[LowKeyW-1:0], p.len, p.data);
endfunction

function automatic logic same_pfx(input logic [KeyW-1:0] key_a, input logic [LenW-1:0] len_a,
                                  input logic [KeyW-1:0] key_b, input logic [LenW-1:0] len_b);
  return key_a == key_b && len_a == len_b;
endfunction

// Node taken from a block of the live version loses its private flags
function automatic node_t owned(input node_t n, input logic priv);
  node_t o;
  o = n;
  if (!priv) begin
    o.cpriv = 1'b0;
    o.lpriv = 1'b0;
  end
  return o;
endfunction
