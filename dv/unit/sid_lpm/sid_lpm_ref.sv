// Sequential reference of the SID table: a list of prefixes per version with longest-match search.
class sid_lpm_ref;
  typedef struct packed {
    logic [6:0]  len;
    logic [63:0] key;
  } pfx_key_t;

  // Prefix to its data (the behavior in the SID table)
  logic [8:0] table_q[pfx_key_t];

  static function logic [63:0] mask(input int len);
    return (len == 0) ? 64'd0 : ~(64'hffff_ffff_ffff_ffff >> len);
  endfunction

  function bit has(input logic [63:0] key, input int len);
    pfx_key_t k;
    k.len = 7'(len);
    k.key = key & mask(len);
    return table_q.exists(k);
  endfunction

  function void add(input logic [63:0] key, input int len, input logic [8:0] behav);
    pfx_key_t k;
    k.len = 7'(len);
    k.key = key & mask(len);
    table_q[k] = behav;
  endfunction

  function void del(input logic [63:0] key, input int len);
    pfx_key_t k;
    k.len = 7'(len);
    k.key = key & mask(len);
    table_q.delete(k);
  endfunction

  function int size();
    return table_q.num();
  endfunction

  // Longest match: try every length from the longest down
  function bit lookup(input logic [63:0] key, output logic [8:0] behav);
    pfx_key_t k;
    behav = '0;
    for (int len = 64; len >= 0; len--) begin
      k.len = 7'(len);
      k.key = key & mask(len);
      if (table_q.exists(k)) begin
        behav = table_q[k];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void copy_from(input sid_lpm_ref other);
    table_q = other.table_q;
  endfunction
endclass
