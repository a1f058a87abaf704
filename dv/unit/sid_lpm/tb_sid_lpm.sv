// Unit testbench of the SID table.
`timescale 1ns / 1ps

module tb_sid_lpm;
  import pna_pkg::*;

  localparam int unsigned MaxLatency = 15;
  localparam int unsigned Capacity = NumPrefixes;

  // Layout of the SID instance words, used only by the structural checks
  localparam int unsigned Fan = 32;
  localparam int unsigned LeafBank = 13;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT
  logic          init_busy;
  logic          lkup_valid;
  pna_lkup_req_t lkup;
  logic          res_valid;
  pna_lpm_res_t  res;
  logic          cmd_valid;
  logic          cmd_ready;
  pna_sid_cmd_t  cmd;
  logic          done_valid;
  pna_status_e   done_status;
  logic          live_ver;
  logic          commit;
  logic          reclaim;
  logic          reclaim_done;

  pna_sid_lpm dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .init_busy_o   (init_busy),
      .lkup_valid_i  (lkup_valid),
      .lkup_i        (lkup),
      .res_valid_o   (res_valid),
      .res_o         (res),
      .cmd_valid_i   (cmd_valid),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd),
      .done_valid_o  (done_valid),
      .done_status_o (done_status),
      .live_ver_i    (live_ver),
      .commit_i      (commit),
      .reclaim_i     (reclaim),
      .reclaim_done_o(reclaim_done)
  );

  // TEST CONTROL
  string  test_name;
  int     seed;
  longint cycle;
  longint watchdog;
  bit     trace;

  function automatic void fail(input string reason);
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1, "FAIL %s: %s", test_name, reason);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      fail($sformatf("watchdog expired after %0d cycles", cycle));
    end
  end

  // REFERENCE
  sid_lpm_ref        ref_live;
  sid_lpm_ref        ref_pend;

  // Pools of prefixes used to pick keys and commands
  logic       [63:0] pool_key [$];
  int                pool_len [$];

  function automatic logic [63:0] norm(input logic [63:0] key, input int len);
    return key & sid_lpm_ref::mask(len);
  endfunction

  // LOOKUP DRIVER
  // Lookups go out every other cycle while enabled; each is checked against the version live at its issue.
  typedef struct {
    logic [63:0] key;
    bit          hit;
    logic [8:0]  behav;
    longint      issued;
    bit          ver;
  } expect_t;

  expect_t        expq          [$];
  int             inflight      [2];
  bit             lk_enable;
  int             lk_gap;  // idle cycles before the next lookup
  bit             lk_jitter;  // random gaps of one to three cycles instead of one
  bit             commit_req;
  bit             flip_pending;
  int             lookups_done;
  logic    [63:0] lk_forced_key;
  bit             lk_forced;

  function automatic logic [63:0] pick_key();
    int r;
    int i;
    logic [63:0] k;
    r = $urandom_range(99);
    if (pool_key.size() > 0 && r < 70) begin
      i = $urandom_range(pool_key.size() - 1);
      k = {$urandom, $urandom};
      if (r < 20) begin
        return pool_key[i];
      end
      return pool_key[i] | (k & ~sid_lpm_ref::mask(pool_len[i]));
    end
    k = {$urandom, $urandom};
    if (r < 90) begin
      k[63:40] = 24'hfc00_a1;
    end
    return k;
  endfunction

  always @(negedge clk) begin
    expect_t e;
    commit <= 1'b0;
    lkup_valid <= 1'b0;
    if (rst_n) begin
      if (flip_pending) begin
        live_ver = !live_ver;
        ref_live.copy_from(ref_pend);
        flip_pending = 1'b0;
      end
      if (commit_req) begin
        commit <= 1'b1;
        commit_req   = 1'b0;
        flip_pending = 1'b1;
      end
      if ((lk_enable || lk_forced) && lk_gap == 0) begin
        e.key    = lk_forced ? lk_forced_key : pick_key();
        lk_forced = 1'b0;
        e.hit    = ref_live.lookup(e.key, e.behav);
        e.issued = cycle;
        e.ver    = live_ver;
        expq.push_back(e);
        inflight[live_ver]++;
        lkup_valid  <= 1'b1;
        lkup.da     <= {e.key, 64'($urandom)};
        lkup.sa_pfx <= {$urandom, $urandom};
        lkup.tag    <= 16'($urandom);
        lkup.ver    <= live_ver;
        lk_gap = lk_jitter ? $urandom_range(3, 1) : 1;
      end else if (lk_gap > 0) begin
        lk_gap--;
      end
    end
  end

  // RESULT CHECK
  always @(posedge clk) begin
    expect_t e;
    if (rst_n && res_valid) begin
      if (expq.size() == 0) begin
        fail("result without a lookup");
      end
      e = expq.pop_front();
      inflight[e.ver]--;
      lookups_done++;
      if (cycle - e.issued > MaxLatency) begin
        fail($sformatf("result %0d cycles after issue", cycle - e.issued));
      end
      if (res.hit !== e.hit || (e.hit && res.behav !== pna_behav_e'(e.behav[1:0]))) begin
        snapshot();
        dump_path(e.key, e.ver);
        fail($sformatf(
             "lookup %h ver %0d: got hit %0d behav %0d, expected hit %0d behav %0d",
             e.key,
             e.ver,
             res.hit,
             res.behav,
             e.hit,
             e.behav
             ));
      end
    end
  end

  // COMMANDS
  int n_ok, n_dup, n_nf, n_full;
  int peak_words[LeafBank+1];  // most words in use at once, copy-on-write copies included

  task automatic send_cmd(input bit del, input logic [63:0] key, input int len,
                          input logic [1:0] behav, output pna_status_e status);
    @(negedge clk);
    cmd_valid  <= 1'b1;
    cmd.del    <= del;
    cmd.prefix <= key | (del ? 64'd0 : ({$urandom, $urandom} & ~sid_lpm_ref::mask(len)));
    cmd.plen   <= 7'(len);
    cmd.behav  <= pna_behav_e'(behav);
    do @(posedge clk); while (!cmd_ready);
    @(negedge clk);
    cmd_valid <= 1'b0;
    cmd       <= '0;
    do @(posedge clk); while (!done_valid);
    status = done_status;
    if (done_valid) begin
      @(posedge clk);
      if (done_valid) fail("two results for one command");
    end
  endtask

  // Sends a command and checks its status against the reference.
  // Running out of blocks is legal only where allow_full is set, and a refused command changes nothing.
  task automatic do_cmd(input bit del, input logic [63:0] key, input int len,
                        input logic [1:0] behav, input bit allow_full = 1'b0);
    pna_status_e got;
    pna_status_e exp;
    key = norm(key, len);
    if (del) begin
      exp = ref_pend.has(key, len) ? StatusOk : StatusNotFound;
    end else if (ref_pend.has(key, len)) begin
      exp = StatusDuplicate;
    end else if (ref_pend.size() >= Capacity) begin
      exp = StatusTableFull;
    end else begin
      exp = StatusOk;
    end
    send_cmd(del, key, len, behav, got);
    if (got != exp && !(allow_full && got == StatusTableFull && exp == StatusOk)) begin
      fail(
          $sformatf(
          "%s %h/%0d: status %s, expected %s", del ? "del" : "add", key, len, got.name(), exp.name()
          ));
    end
    unique case (got)
      StatusOk:        n_ok++;
      StatusDuplicate: n_dup++;
      StatusNotFound:  n_nf++;
      default:         n_full++;
    endcase
    for (int b = 1; b <= LeafBank; b++) begin
      int used;
      used = depth_of[b] - int'(dut.u_trie.u_alloc.free_q[b]);
      if (used > peak_words[b]) peak_words[b] = used;
    end
    if (trace) begin
      $display("cmd %s %h/%0d -> %s", del ? "del" : "add", key, len, got.name());
      request_dump(key, !live_ver);
    end
    if (got == StatusOk) begin
      if (del) begin
        ref_pend.del(key, len);
      end else begin
        ref_pend.add(key, len, behav);
        pool_key.push_back(key);
        pool_len.push_back(len);
      end
    end
  endtask

  // Commit as the table manager does: commit pulse, flip, drain the old version, reclaim.
  task automatic do_commit(input bit check = 1'b1);
    bit old;
    @(negedge clk);
    old = live_ver;
    commit_req = 1'b1;
    do @(posedge clk); while (commit_req || flip_pending);
    while (inflight[old] != 0) @(posedge clk);
    @(negedge clk);
    reclaim <= 1'b1;
    reclaim_start = cycle;
    @(negedge clk);
    reclaim <= 1'b0;
    do @(posedge clk); while (!reclaim_done);
    if (cycle - reclaim_start > reclaim_max) reclaim_max = cycle - reclaim_start;
    if (check) begin
      request_check();
    end
  endtask

  // STRUCTURAL CHECKS
  // Every block is either reachable from the live root table or on a free list, never both.
  // The banks are copied into the testbench first, so that the walks below read plain arrays.
  logic [93:0] snap     [LeafBank+1] [8192];
  logic [15:0] snap_root[      1024];
  int          depth_of [LeafBank+1];

  `define SNAP_NODE(
      b) \
    depth_of[b] = $size(dut.u_trie.u_search.u_mem.g_node[b].u_ram.mem_q); \
    for (int i = 0; i < depth_of[b]; i++) snap[b][i] = 94'(dut.u_trie.u_search.u_mem.g_node[b].u_ram.mem_q[i]);

  task automatic snapshot();
    `SNAP_NODE(1)
    `SNAP_NODE(2)
    `SNAP_NODE(3)
    `SNAP_NODE(4)
    `SNAP_NODE(5)
    `SNAP_NODE(6)
    `SNAP_NODE(7)
    `SNAP_NODE(8)
    `SNAP_NODE(9)
    `SNAP_NODE(10)
    `SNAP_NODE(11)
    `SNAP_NODE(12)
    depth_of[LeafBank] = 2 * $size(dut.u_trie.u_search.u_mem.g_leaf[0].u_ram.mem_q);
    for (int i = 0; i < depth_of[LeafBank] / 2; i++) begin
      snap[LeafBank][2*i]   = 94'(dut.u_trie.u_search.u_mem.g_leaf[0].u_ram.mem_q[i]);
      snap[LeafBank][2*i+1] = 94'(dut.u_trie.u_search.u_mem.g_leaf[1].u_ram.mem_q[i]);
    end
    for (int i = 0; i < 512; i++) begin
      snap_root[i]     = dut.u_trie.u_search.u_mem.g_rt[0].u_ram.mem_q[i];
      snap_root[512+i] = dut.u_trie.u_search.u_mem.g_rt[1].u_ram.mem_q[i];
    end
  endtask

  `undef SNAP_NODE

  function automatic logic [93:0] node_word(input int bank, input int addr);
    return snap[bank][addr];
  endfunction

  function automatic int bank_depth(input int bank);
    return depth_of[bank];
  endfunction

  function automatic int popc(input logic [Fan-1:0] v);
    return $countones(v);
  endfunction

  function automatic int block_of(input int n);
    int s;
    s = 1;
    while (s < n) s = s * 2;
    return s;
  endfunction

  // Node fields, least significant first: tag, lpriv, cpriv, fbd[2], fbv, iv, lptr[13], cptr[10], lo, hi
  int used_words[LeafBank+1];
  int prefixes_seen;

  // Walks the nodes below one root entry with an explicit list instead of recursion
  function automatic void walk_node(input int level0, input int addr0);
    int open_level[$];
    int open_addr [$];
    open_level.push_back(level0);
    open_addr.push_back(addr0);
    while (open_level.size() != 0) begin
      logic [93:0] w;
      logic [Fan-1:0] hi, lo, child, one, two;
      int level, addr, cptr, iv, nch, lw;
      level = open_level.pop_back();
      addr  = open_addr.pop_back();
      w     = node_word(level, addr);
      hi    = w[93:62];
      lo    = w[61:30];
      cptr  = int'(w[29:20]);
      iv    = int'(w[6]);
      child = hi & lo;
      one   = lo & ~hi;
      two   = hi & ~lo;
      nch   = popc(child);
      lw    = popc(one) + 2 * popc(two);
      if (w[0]) fail($sformatf("live node on a free list: bank %0d word %0d", level, addr));
      if (nch + iv > 0) used_words[level+1] += block_of(nch + iv);
      if (lw > 0) used_words[LeafBank] += block_of(lw);
      prefixes_seen += lw;
      if (iv != 0) prefixes_seen += $countones(node_word(level + 1, cptr + nch) & 94'hffff_fffe);
      for (int j = 0; j < nch; j++) begin
        open_level.push_back(level + 1);
        open_addr.push_back(cptr + j);
      end
    end
  endfunction

  // Path of a key through the trie of one version, printed for failure analysis
  function automatic void dump_path(input logic [63:0] key, input bit ver);
    logic [15:0] e;
    logic [93:0] w;
    int level, addr, b, nch;
    logic [Fan-1:0] hi, lo;
    e = snap_root[{ver, key[63:55]}];
    $display("  root %0d: kind %0d ptr %0d priv %0d", key[63:55], e[15:14], e[13:1], e[0]);
    if (e[15:14] != 3) return;
    level = 1;
    addr  = int'(e[13:1]);
    forever begin
      w   = node_word(level, addr);
      hi  = w[93:62];
      lo  = w[61:30];
      b   = int'((key >> (64 - 9 - 5 * level)) & 64'h1f);
      nch = popc(hi & lo);
      $display(
          "  level %0d word %0d: hi %h lo %h cptr %0d lptr %0d iv %0d fb %0d/%0d priv %0d%0d branch %0d",
          level, addr, hi, lo, w[29:20], w[19:7], w[6], w[5], w[4:3], w[2], w[1], b);
      if (w[6]) begin
        $display("    internal word at %0d: %h", int'(w[29:20]) + nch, node_word(
                 level + 1, int'(w[29:20]) + nch));
      end
      if (!(hi[b] && lo[b]) || level == 11) break;
      addr  = int'(w[29:20]) + popc(hi & lo & ((32'd1 << b) - 1));
      level = level + 1;
    end
  endfunction

  task automatic check_conservation();
    logic [15:0] e;
    logic [15:0] ep;
    int kind, ptr;
    int free_walk[LeafBank+1];
    snapshot();
    for (int b = 1; b <= LeafBank; b++) begin
      used_words[b] = 0;
      free_walk[b]  = 0;
    end
    prefixes_seen = 0;
    for (int i = 0; i < 512; i++) begin
      e    = snap_root[{live_ver, 9'(i)}];
      ep   = snap_root[{!live_ver, 9'(i)}];
      kind = int'(e[15:14]);
      ptr  = int'(e[13:1]);
      if (e[15:1] !== ep[15:1] || ep[0] !== 1'b0) begin
        fail($sformatf("pending root entry %0d differs from the live one after reclaim", i));
      end
      if (kind == 3) begin
        used_words[1] += 1;
        walk_node(1, ptr);
      end else if (kind != 0) begin
        used_words[LeafBank] += block_of(kind);
        prefixes_seen += kind;
      end
    end
    // Free lists, followed through the free blocks themselves
    for (int b = 1; b <= LeafBank; b++) begin
      for (int c = 0; c < 7; c++) begin
        int p;
        int steps;
        logic [93:0] w;
        if (dut.u_trie.u_alloc.head_v_q[b][c]) begin
          p = int'(dut.u_trie.u_alloc.head_q[b][c]);
          steps = 0;
          forever begin
            w = node_word(b, p);
            if (!w[0] || int'(w[3:1]) != c) begin
              fail($sformatf("bank %0d class %0d list: word %0d is not a free head", b, c, p));
            end
            free_walk[b] += 1 << c;
            steps++;
            if (steps > bank_depth(b)) fail("free list loops");
            if (!w[31]) break;
            p = int'(w[30:18]);
          end
        end
      end
      if (free_walk[b] != int'(dut.u_trie.u_alloc.free_q[b])) begin
        fail($sformatf(
             "bank %0d: free lists hold %0d words, counter says %0d",
             b,
             free_walk[b],
             dut.u_trie.u_alloc.free_q[b]
             ));
      end
      if (used_words[b] + free_walk[b] != bank_depth(b)) begin
        fail($sformatf(
             "bank %0d: %0d used + %0d free != %0d words",
             b,
             used_words[b],
             free_walk[b],
             bank_depth(
                 b
             )
             ));
      end
    end
    if (prefixes_seen != ref_live.size()) begin
      fail($sformatf("live trie holds %0d prefixes, reference %0d", prefixes_seen, ref_live.size()
           ));
    end
    conservation_checks++;
  endtask

  int            conservation_checks;
  longint        reclaim_start;
  longint        reclaim_max;  // longest reclaim seen, for the design notes
  // The structural checks run in one process, so that their code exists once; tasks ask for them by flag.
  bit            check_req;
  bit            snap_req;
  bit            dump_req;
  logic   [63:0] dump_key;
  bit            dump_ver;

  always @(posedge clk) begin
    if (snap_req) begin
      snapshot();
      snap_req = 1'b0;
    end
    if (dump_req) begin
      snapshot();
      dump_path(dump_key, dump_ver);
      dump_req = 1'b0;
    end
    if (check_req) begin
      check_conservation();
      check_req = 1'b0;
    end
  end

  task automatic request_check();
    check_req = 1'b1;
    while (check_req) @(negedge clk);
  endtask

  task automatic request_dump(input logic [63:0] key, input bit ver);
    dump_key = key;
    dump_ver = ver;
    dump_req = 1'b1;
    while (dump_req) @(negedge clk);
  endtask

  // RESET AND IDLE
  task automatic do_reset();
    rst_n        = 1'b0;
    cmd_valid    = 1'b0;
    cmd          = '0;
    reclaim      = 1'b0;
    commit       = 1'b0;
    live_ver     = 1'b0;
    lk_enable    = 1'b0;
    lk_forced    = 1'b0;
    commit_req   = 1'b0;
    flip_pending = 1'b0;
    expq.delete();
    inflight[0] = 0;
    inflight[1] = 0;
    ref_live = new();
    ref_pend = new();
    pool_key.delete();
    pool_len.delete();
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait_init();
    snap_req = 1'b1;
    while (snap_req) @(negedge clk);
    foreach (peak_words[b]) peak_words[b] = 0;
  endtask

  task automatic wait_init();
    longint start;
    start = cycle;
    @(posedge clk);
    while (init_busy) @(posedge clk);
    if (cycle - start > 4096) fail($sformatf("initialization took %0d cycles", cycle - start));
    $display("INFO initialization took %0d cycles", cycle - start);
  endtask

  task automatic drain_lookups();
    lk_enable = 1'b0;
    while (expq.size() != 0) @(posedge clk);
  endtask

  // RANDOM PREFIXES
  function automatic void random_pfx(output logic [63:0] key, output int len);
    int r;
    r = $urandom_range(99);
    if (pool_key.size() > 0 && r < 60) begin
      int i;
      i   = $urandom_range(pool_key.size() - 1);
      len = pool_len[i] + $urandom_range(16) - 8;
      if (len < 16) len = 16;
      if (len > 64) len = 64;
      key = pool_key[i] | ({$urandom, $urandom} & ~sid_lpm_ref::mask(pool_len[i]));
    end else begin
      len = $urandom_range(64, 16);
      key = {$urandom, $urandom};
      if (r < 95) key[63:40] = 24'hfc00_a1;
    end
    key = norm(key, len);
  endfunction

  // TESTS
  task automatic test_basic();
    logic [63:0] a;
    a = 64'hfc00_a100_0000_0000;
    lk_enable = 1'b1;
    do_cmd(0, a, 24, 3);
    do_cmd(0, a, 24, 3);  // duplicate
    do_cmd(1, a | 64'h0000_0080_0000_0000, 40, 0);  // absent
    do_cmd(0, a | 64'h0000_0017_0000_0000, 40, 0);  // root bucket of two
    do_cmd(0, a | 64'h0000_0017_1800_0000, 64, 1);  // third prefix: new node
    do_cmd(0, a | 64'h0000_0017_1800_0000, 45, 2);  // internal prefix
    do_cmd(0, a | 64'h0000_0017_1800_0001, 64, 1);  // deep chain
    do_cmd(0, a | 64'h0000_0017_1800_0002, 63, 2);
    do_commit();
    repeat (200) @(posedge clk);
    do_cmd(1, a | 64'h0000_0017_1800_0000, 45, 0);
    do_cmd(1, a | 64'h0000_0017_1800_0000, 45, 0);  // already gone
    do_cmd(1, a | 64'h0000_0017_1800_0001, 64, 0);
    do_commit();
    repeat (200) @(posedge clk);
    do_cmd(1, a | 64'h0000_0017_1800_0002, 63, 0);
    do_cmd(1, a | 64'h0000_0017_1800_0000, 64, 0);
    do_cmd(1, a | 64'h0000_0017_0000_0000, 40, 0);
    do_cmd(1, a, 24, 0);
    do_commit();
    repeat (100) @(posedge clk);
    drain_lookups();
  endtask

  task automatic test_random(input int commands, input int max_prefixes);
    logic [63:0] key;
    int len;
    lk_enable = 1'b1;
    for (int n = 0; n < commands; n++) begin
      int r;
      r = $urandom_range(99);
      if (r < 3) begin
        do_commit();
      end else if (r < 55 && ref_pend.size() < max_prefixes) begin
        random_pfx(key, len);
        do_cmd(0, key, len, 2'($urandom));
      end else begin
        if (pool_key.size() > 0 && $urandom_range(99) < 80) begin
          int i;
          i   = $urandom_range(pool_key.size() - 1);
          key = pool_key[i];
          len = pool_len[i];
        end else begin
          random_pfx(key, len);
        end
        do_cmd(1, key, len, 0);
      end
    end
    do_commit();
    // Delete everything and check that no block is left behind
    foreach (pool_key[i]) begin
      if (ref_pend.has(pool_key[i], pool_len[i])) begin
        do_cmd(1, pool_key[i], pool_len[i], 0);
      end
      if (i % 64 == 63) do_commit();
    end
    do_commit();
    if (ref_live.size() != 0 || used_words[LeafBank] != 0)
      fail("table not empty after deleting all");
    drain_lookups();
  endtask

  // A lookup issued just before a commit must see the old version at every level.
  task automatic test_commit_mid();
    logic [63:0] base;
    logic [63:0] key;
    base = 64'hfc00_a123_4567_0000;
    lk_enable = 1'b0;
    for (int i = 0; i < 6; i++) begin
      do_cmd(0, base | (64'(i) << 3), 61, 2'(i));
    end
    do_cmd(0, base, 40, 3);
    do_commit();
    for (int delay = 0; delay <= 16; delay++) begin
      // Pending version: the deep prefixes change behavior, the /40 goes away
      for (int i = 0; i < 6; i++) begin
        do_cmd(1, base | (64'(i) << 3), 61, 0);
        do_cmd(0, base | (64'(i) << 3), 61, 2'(i + delay + 1));
      end
      do_cmd(1, base, 40, 0);
      do_cmd(0, base | 64'h0000_0000_0000_0040, 58, 1);
      key = base | (64'($urandom_range(5)) << 3) | 64'($urandom_range(7));
      @(negedge clk);
      lk_forced_key = key;
      lk_forced     = 1'b1;
      repeat (delay) @(posedge clk);
      do_commit();
      // Back to the original table for the next round
      for (int i = 0; i < 6; i++) begin
        do_cmd(1, base | (64'(i) << 3), 61, 0);
        do_cmd(0, base | (64'(i) << 3), 61, 2'(i));
      end
      do_cmd(0, base, 40, 3);
      do_cmd(1, base | 64'h0000_0000_0000_0040, 58, 0);
      lk_enable = 1'b1;
      do_commit();
      lk_enable = 1'b0;
      drain_lookups();
    end
  endtask

  // Storage benchmark: 4,096 prefixes /40 to /64 under 256 random /40 locators in one /24 block.
  task automatic test_storage();
    logic [63:0] locator[256];
    logic [63:0] key;
    int len;
    int batch;
    longint total_bits;
    longint bank_bits;
    real per_prefix;
    sid_lpm_ref seen;
    logic [23:0] block;
    int fails;

    block = 24'($urandom);
    seen  = new();
    for (int i = 0; i < 256; i++) begin
      do begin
        locator[i] = {block, 16'($urandom), 24'd0};
      end while (seen.has(
          locator[i], 40
      ));
      seen.add(locator[i], 40, 0);
    end
    lk_enable = 1'b1;
    batch = 0;
    fails = 0;
    for (int n = 0; n < Capacity; n++) begin
      do begin
        len = $urandom_range(64, 40);
        key = norm(locator[$urandom_range(255)] | {40'd0, 24'($urandom)}, len);
      end while (ref_pend.has(
          key, len
      ));
      do_cmd(0, key, len, 2'($urandom), 1'b1);
      if (!ref_pend.has(key, len)) fails++;
      if (++batch == 64) begin
        do_commit();
        batch = 0;
      end
    end
    do_commit();
    if (fails != 0) fail($sformatf("%0d inserts failed", fails));

    // One more prefix: the table is full
    do_cmd(0, {block, 16'h0, 24'h1}, 64, 0);

    // Every bank of the trie, its copy-on-write reserve and the release lists
    bank_bits = 2 * longint'($size(dut.u_trie.u_search.u_mem.g_rt[0].u_ram.mem_q)) *
        $bits(dut.u_trie.u_search.u_mem.g_rt[0].u_ram.mem_q[0]);
    for (int b = 1; b <= LeafBank; b++) begin
      bank_bits += longint'(bank_depth(b)) *
          ((b == LeafBank) ? $bits(dut.u_trie.u_search.u_mem.g_leaf[0].u_ram.mem_q[0]) :
           $bits(dut.u_trie.u_search.u_mem.g_node[1].u_ram.mem_q[0]));
    end
    total_bits = bank_bits + longint'($size(dut.u_trie.u_release.u_deferred.mem_q)) *
        $bits(dut.u_trie.u_release.u_deferred.mem_q[0]) +
        longint'($size(dut.u_trie.u_release.u_journal.mem_q)) *
        $bits(dut.u_trie.u_release.u_journal.mem_q[0]);
    per_prefix = real'(total_bits) / real'(Capacity);
    $display("STORAGE bits_per_prefix=%0.1f total_bits=%0d prefixes=%0d", per_prefix, total_bits,
             ref_live.size());
    $display("STORAGE trie_bank_bits=%0d release_list_bits=%0d", bank_bits, total_bits - bank_bits);
    for (int b = 1; b <= LeafBank; b++) begin
      $display("STORAGE bank %0d depth %0d used %0d peak %0d", b, bank_depth(b), used_words[b],
               peak_words[b]);
    end
    if (per_prefix > 160.0) fail($sformatf("%0.1f bits per prefix is over 160", per_prefix));
    drain_lookups();
  endtask

  // SID PLANS UNLIKE THE BENCHMARK
  // Prefixes that any plan can hold (interface specification, Tables and versions): the level-11
  // internal-word bank holds 32 words, of which inserts may take 28. A word is needed only by a level-11
  // node, which needs three prefixes under one level-10 branch, and one insert per word of a node built
  // in an earlier batch copies that word. The cheapest overflow is 15 nodes and 14 copies, 59 inserts.
  localparam int unsigned GuaranteedPrefixes = 49;

  // Inserts a prefix and tells whether it was refused for lack of blocks
  task automatic try_add(input logic [63:0] key, input int len, output bit full);
    int full_before;
    full_before = n_full;
    do_cmd(0, key, len, 2'($urandom), 1'b1);
    full = (n_full != full_before);
  endtask

  // Inserts prefixes of one plan until the first TABLE_FULL, and reports how many the table holds then.
  task automatic test_capacity();
    string plan;
    logic [63:0] locator[256];
    logic [63:0] base[$];
    logic [63:0] key;
    logic [23:0] block;
    sid_lpm_ref seen;
    int len;
    int batch;
    int held;
    bit full;

    if (!$value$plusargs("plan=%s", plan)) plan = "all64";
    block = 24'($urandom);
    seen  = new();
    for (int i = 0; i < 256; i++) begin
      do begin
        locator[i] = {block, 16'($urandom), 24'd0};
      end while (seen.has(
          locator[i], 40
      ));
      seen.add(locator[i], 40, 0);
    end
    lk_enable = 1'b1;
    batch = 0;
    full = 1'b0;

    unique case (plan)
      // 4,096 /64 prefixes under the 256 locators
      "all64": begin
        for (int n = 0; n < Capacity && !full; n++) begin
          do begin
            key = locator[$urandom_range(255)] | {40'd0, 24'($urandom)};
          end while (ref_pend.has(
              key, 64
          ));
          try_add(key, 64, full);
          if (++batch == 64) begin
            do_commit();
            batch = 0;
          end
        end
      end
      // The 256 /40 locators, then /40 prefixes anywhere in the /24 block
      "all40": begin
        for (int n = 0; n < Capacity && !full; n++) begin
          if (n < 256) begin
            key = locator[n];
          end else begin
            do begin key = {block, 16'($urandom), 24'd0};
                end while (ref_pend.has(key, 40));
          end
          try_add(key, 40, full);
          if (++batch == 64) begin
            do_commit();
            batch = 0;
          end
        end
      end
      // Level-11 nodes with an internal word: a /60 and two /64 under one level-10 branch
      "deep_nodes": begin
        for (int g = 0; g < Capacity / 3 && !full; g++) begin
          do begin
            key = locator[$urandom_range(255)] | {40'd0, 19'($urandom), 5'd0};
          end while (seen.has(
              key, 59
          ));
          seen.add(key, 59, 0);
          try_add(key, 60, full);
          if (!full) try_add(key | 64'd1, 64, full);
          if (!full) try_add(key | 64'd2, 64, full);
          batch += 3;
          if (batch >= 63) begin
            do_commit();
            batch = 0;
          end
        end
      end
      // Fifteen such nodes in one batch, then a /61 into each of them in the next, which copies its word
      "deep_copies": begin
        for (int g = 0; g < 15 && !full; g++) begin
          do begin
            key = locator[$urandom_range(255)] | {40'd0, 19'($urandom), 5'd0};
          end while (seen.has(
              key, 59
          ));
          seen.add(key, 59, 0);
          base.push_back(key);
          try_add(key, 60, full);
          if (!full) try_add(key | 64'd1, 64, full);
          if (!full) try_add(key | 64'd2, 64, full);
        end
        do_commit();
        foreach (base[g]) begin
          if (!full) try_add(base[g] | 64'h18, 61, full);
        end
      end
      default: fail($sformatf("unknown plan %s", plan));
    endcase
    do_commit();

    held = ref_live.size();
    $display("CAPACITY plan=%s prefixes=%0d table_full=%0d", plan, held, full);
    for (int b = 1; b <= LeafBank; b++) begin
      $display("CAPACITY bank %0d depth %0d used %0d peak %0d", b, bank_depth(b), used_words[b],
               peak_words[b]);
    end
    if (held < GuaranteedPrefixes) begin
      fail($sformatf(
           "%0d prefixes held, below the %0d that any plan holds", held, GuaranteedPrefixes));
    end
    drain_lookups();
  endtask

  // One node with seventeen words in its child block (class 5, 32 words) in a 64-word bank, then one
  // insert below it in the next batch, which copies the whole block. An insert may be refused only once
  // the prefixes that any plan holds are present.
  //   wide_level10: a level-10 node with 16 level-11 children (three /64 each) and a /56 internal
  //                 prefix, 49 prefixes, then a /64 into the first child (bank 11)
  //   wide_level1:  a level-1 node with 17 level-2 children (three /40 each), 51 prefixes, then a /40
  //                 into the first child (bank 2)
  task automatic test_wide_node();
    string plan;
    logic [63:0] base;
    logic [63:0] key[$];
    int len[$];
    logic [63:0] last_key;
    int last_len;
    bit full;

    if (!$value$plusargs("plan=%s", plan)) plan = "wide_level10";
    lk_enable = 1'b1;
    unique case (plan)
      "wide_level10": begin
        base = {24'hfc00_a1, 16'($urandom), 14'($urandom), 10'd0};
        for (int c = 0; c < 16; c++) begin
          for (int j = 0; j < 3; j++) begin
            key.push_back(base | (64'(c) << 5) | 64'(j));
            len.push_back(64);
          end
        end
        key.push_back(base);
        len.push_back(56);
        last_key = base | 64'd3;
        last_len = 64;
      end
      "wide_level1": begin
        base = {9'($urandom), 55'd0};
        for (int c = 0; c < 17; c++) begin
          for (int j = 0; j < 3; j++) begin
            key.push_back(base | (64'(c) << 50) | (64'(j) << 45));
            len.push_back(40);
          end
        end
        last_key = base | (64'd3 << 45);
        last_len = 40;
      end
      default: fail($sformatf("unknown plan %s", plan));
    endcase
    foreach (key[i]) begin
      try_add(key[i], len[i], full);
      if (full && i < GuaranteedPrefixes) begin
        fail($sformatf("TABLE_FULL at insert %0d of the first batch", i + 1));
      end
    end
    do_commit();
    for (int b = 1; b <= LeafBank; b++) begin
      $display("WIDE bank %0d depth %0d used %0d free %0d", b, bank_depth(b), used_words[b],
               dut.u_trie.u_alloc.free_q[b]);
    end
    try_add(last_key, last_len, full);
    $display("WIDE plan=%s last insert %0d table_full=%0d", plan, key.size() + 1, full);
    if (full && key.size() < GuaranteedPrefixes) begin
      fail($sformatf("plan %s: TABLE_FULL at insert %0d, below the %0d prefixes that any plan holds",
                     plan, ref_pend.size() + 1, GuaranteedPrefixes));
    end
    do_commit();
    drain_lookups();
  endtask

  // Prefixes spread over the whole key space run the small upper banks and the release list out of blocks.
  task automatic test_exhaust();
    logic [63:0] key;
    int len;
    int full_adds;
    int full_dels;
    lk_enable = 1'b1;
    full_adds = 0;
    for (int n = 0; n < 2500; n++) begin
      int full_before;
      full_before = n_full;
      if ($urandom_range(99) < 50 && pool_key.size() > 0) begin
        random_pfx(key, len);
      end else begin
        len = $urandom_range(64, 16);
        key = norm({$urandom, $urandom}, len);
      end
      do_cmd(0, key, len, 2'($urandom), 1'b1);
      if (n_full != full_before) full_adds++;
      if (n % 128 == 127) do_commit();
    end
    do_commit();
    if (full_adds == 0) fail("no insert ran out of blocks");
    // One long batch of deletes until the release list is full
    full_dels = 0;
    foreach (pool_key[i]) begin
      int full_before;
      full_before = n_full;
      if (ref_pend.has(pool_key[i], pool_len[i])) begin
        do_cmd(1, pool_key[i], pool_len[i], 0, 1'b1);
      end
      if (n_full != full_before) begin
        full_dels++;
        break;
      end
    end
    do_commit();
    if (full_dels == 0) fail("the release list never filled");
    for (int pass = 0; pass < 8 && ref_pend.size() != 0; pass++) begin
      foreach (pool_key[i]) begin
        if (ref_pend.has(pool_key[i], pool_len[i])) begin
          do_cmd(1, pool_key[i], pool_len[i], 0, 1'b1);
        end
        if (i % 32 == 31) do_commit();
      end
      do_commit();
    end
    if (ref_live.size() != 0) fail($sformatf("%0d prefixes could not be deleted", ref_live.size()));
    $display("INFO exhaust: %0d inserts and %0d deletes refused for lack of blocks", full_adds,
             full_dels);
    drain_lookups();
  endtask

  // Reset in the middle of an update and of lookups, then a command right after the walk.
  task automatic test_reset();
    logic [63:0] key;
    int len;
    lk_enable = 1'b1;
    for (int n = 0; n < 150; n++) begin
      random_pfx(key, len);
      do_cmd(0, key, len, 2'($urandom));
    end
    do_commit();
    random_pfx(key, len);
    fork
      begin
        pna_status_e st;
        send_cmd(0, key, len, 1, st);
      end
      begin
        repeat ($urandom_range(60, 5)) @(posedge clk);
      end
    join_any
    disable fork;
    @(negedge clk);
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    repeat (3) @(posedge clk);
    do_reset();
    // First cycle after the walk: a command and a lookup
    lk_enable = 1'b1;
    do_cmd(0, 64'hfc00_a100_0000_0000, 32, 1);
    do_commit();
    repeat (100) @(posedge clk);
    drain_lookups();
    if (ref_live.size() != 1) fail("table not empty after reset");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    lk_jitter = $test$plusargs("jitter");
    if (!$value$plusargs("timeout=%d", watchdog)) watchdog = 20_000_000;
    void'($urandom(seed));
    cycle = 0;
    conservation_checks = 0;
    lookups_done = 0;
    lkup_valid = 1'b0;
    lkup = '0;
    do_reset();
    unique case (test_name)
      "basic":      test_basic();
      "random":     test_random(1500, 300);
      "dense":      test_random(1500, 60);
      "commit_mid": test_commit_mid();
      "storage":    test_storage();
      "capacity":   test_capacity();
      "reset":      test_reset();
      "exhaust":    test_exhaust();
      "wide_node":  test_wide_node();
      default:      fail($sformatf("unknown test %s", test_name));
    endcase
    if (conservation_checks == 0) fail("no conservation check ran");
    $display(
        "INFO %s: %0d lookups, %0d ok, %0d duplicate, %0d not found, %0d full, %0d reclaim checks, %0d cycles",
        test_name, lookups_done, n_ok, n_dup, n_nf, n_full, conservation_checks, cycle);
    $display("INFO %s: longest reclaim %0d cycles", test_name, reclaim_max);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
