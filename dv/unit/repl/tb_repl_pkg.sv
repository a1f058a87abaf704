// Reference model of the group and child tables, and frame helpers, for the replica buffer testbench.
package tb_repl_pkg;

  import pna_pkg::*;

  typedef byte unsigned bytes_t[$];

  localparam int unsigned BufferLines = 512;  // 32 KB replica buffer
  localparam int unsigned DaByte = 38;  // DA is bytes 38 to 53

  function automatic int lines_of(int bytes);
    return (bytes + 63) / 64;
  endfunction

  function automatic bytes_t random_bytes(int len);
    bytes_t b;
    for (int i = 0; i < len; i++) b.push_back(byte'($urandom));
    return b;
  endfunction

  function automatic bytes_t with_da(bytes_t frame, logic [SidW-1:0] sid);
    bytes_t b = frame;
    for (int i = 0; i < 16; i++) b[DaByte+i] = sid[127-8*i-:8];
    return b;
  endfunction

  function automatic logic [SidW-1:0] random_sid();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // Tables as the specification states them: one group table per version, a pending version that
  // group_set writes, and commit making the pending version live. The previous version is kept for
  // frames looked up before the commit.
  class repl_model;
    logic [SidW-1:0] child[NumChildren];
    pna_grp_t live[NumGroups];
    pna_grp_t prev[NumGroups];
    pna_grp_t pend[NumGroups];
    bit written[NumGroups];  // group_set since the last commit
    int version;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (child[i]) child[i] = random_sid();
      foreach (live[g]) begin
        live[g] = '0;
        prev[g] = '0;
        pend[g] = '0;
        written[g] = 1'b0;
      end
      version = 0;
    endfunction

    function bit tag();
      return 1'(version);
    endfunction

    function pna_grp_t read(int gid, bit ver);
      return (ver == tag()) ? live[gid] : prev[gid];
    endfunction

    // Reads of the previous version are defined until the group is written again.
    function bit old_read_ok(int gid);
      return !written[gid];
    endfunction

    function void grp_write(int gid, pna_grp_t g);
      pend[gid] = g;
      written[gid] = 1'b1;
    endfunction

    function void commit();
      prev = live;
      live = pend;
      foreach (written[g]) written[g] = 1'b0;
      version++;
    endfunction

    function bytes_t copy(bytes_t frame, pna_grp_t g, int i);
      return with_da(frame, child[int'(g.base)+i]);
    endfunction
  endclass

  // Frame handed to the unit, with the copies expected from it
  class repl_frame;
    bytes_t data;
    int stated;  // stated frame length
    bit len_err;
    bit ingress;
    bit ver;
    int gid;
    pna_grp_t grp;
    bytes_t copies[$];
    int id;
    int in_done_cyc;  // cycle its last beat was taken

    function new(bytes_t data, int stated, bit len_err, bit ingress, bit ver, int gid,
                 pna_grp_t grp);
      this.data = data;
      this.stated = stated;
      this.len_err = len_err;
      this.ingress = ingress;
      this.ver = ver;
      this.gid = gid;
      this.grp = grp;
      this.in_done_cyc = -1;
    endfunction

    function int beats();
      return lines_of(data.size());
    endfunction
  endclass

endpackage
