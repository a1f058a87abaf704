// Unit testbench of the producer ACL against a sequential first-match rule list.

module tb_acl;
  import pna_pkg::*;
  import tb_acl_pkg::*;

  localparam longint MaxCyclesDefault = 3_000_000;
  localparam longint AddTimeLimit = 2200;  // twice the stated add time under full lookup load

  // ---------------------------------------------------------------------------
  // CLOCK
  // ---------------------------------------------------------------------------
  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  tb_acl_if main_if (.clk(clk));

  pna_acl u_dut (
      .clk_i         (clk),
      .rst_ni        (main_if.rst_n),
      .init_busy_o   (main_if.init_busy),
      .lkup_valid_i  (main_if.lkup_valid),
      .lkup_i        (main_if.lkup),
      .res_valid_o   (main_if.res_valid),
      .res_o         (main_if.res),
      .cmd_valid_i   (main_if.cmd_valid),
      .cmd_ready_o   (main_if.cmd_ready),
      .cmd_i         (main_if.cmd),
      .done_valid_o  (main_if.done_valid),
      .done_status_o (main_if.done_status),
      .live_ver_i    (main_if.live_ver),
      .commit_i      (main_if.commit),
      .reclaim_i     (main_if.reclaim),
      .reclaim_done_o(main_if.reclaim_done)
  );

  // ---------------------------------------------------------------------------
  // TEST CONTROL
  // ---------------------------------------------------------------------------
  acl_env main_env;
  int     seed;
  longint max_cycles;
  longint ticks;

  always @(posedge clk) begin
    ticks <= ticks + 1;
    if (ticks > max_cycles) fail($sformatf("watchdog expired after %0d cycles", ticks));
  end

  // ---------------------------------------------------------------------------
  // SOURCE PREFIXES
  // ---------------------------------------------------------------------------
  // A pool of prefixes that nest into each other, so that most rules overlap with others
  logic [LocFuncW-1:0] src_prefix[$];
  int                  src_len   [$];

  function automatic void build_sources(input int count);
    src_prefix.delete();
    src_len.delete();
    src_prefix.push_back('0);
    src_len.push_back(0);
    while (src_prefix.size() < count) begin
      logic [LocFuncW-1:0] p;
      int len;
      int parent;
      p = {$urandom, $urandom};
      if ($urandom_range(99) < 75) begin
        parent = $urandom_range(src_prefix.size() - 1);
        len    = src_len[parent] + $urandom_range(16, 1);
        if (len > 64 || $urandom_range(99) < 10) len = 64;
        p = src_prefix[parent] | (p & ~prefix_mask(src_len[parent]));
      end else begin
        len = $urandom_range(64, 1);
      end
      p = p & prefix_mask(len);
      if (!source_known(p, len)) begin
        src_prefix.push_back(p);
        src_len.push_back(len);
      end
    end
  endfunction

  function automatic bit source_known(input logic [LocFuncW-1:0] p, input int len);
    foreach (src_prefix[i]) if (src_prefix[i] == p && src_len[i] == len) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void pick_range(input int top, output int lo, output int hi);
    int r;
    r = $urandom_range(99);
    if (r < 25) begin
      lo = 0;
      hi = top;
    end else if (r < 40) begin
      lo = $urandom_range(top);
      hi = lo;
    end else if (r < 55) begin
      lo = 0;
      hi = $urandom_range(top);
    end else begin
      lo = $urandom_range(top);
      hi = $urandom_range(top, lo);
    end
  endfunction

  function automatic rule_t random_rule();
    int src;
    int qlo, qhi, plo, phi;
    logic [LocFuncW-1:0] p;
    int len;
    if ($urandom_range(99) < 92) begin
      src = $urandom_range(src_prefix.size() - 1);
      p   = src_prefix[src];
      len = src_len[src];
    end else begin
      len = $urandom_range(64);
      p   = {$urandom, $urandom};
    end
    pick_range(255, qlo, qhi);
    pick_range(63, plo, phi);
    return make_rule(1'($urandom), p, len, qlo, qhi, plo, phi);
  endfunction

  function automatic int free_index(input acl_env env, input int span = NumAclRules);
    int start;
    start = $urandom_range(span - 1);
    for (int n = 0; n < span; n++) begin
      int i;
      i = (start + n) % span;
      if (env.model.index_free(i)) return i;
    end
    return start;
  endfunction

  function automatic int pending_index(input acl_env env, input int span = NumAclRules);
    int start;
    start = $urandom_range(span - 1);
    for (int n = 0; n < span; n++) begin
      int i;
      i = (start + n) % span;
      if (env.model.pend.valid[i]) return i;
    end
    return start;
  endfunction

  // Keys at the edges of a rule: first and last values of its ranges and their neighbours
  function automatic void add_edge_keys(input acl_env env, input rule_t r);
    int   qids[$];
    int   pids[$];
    key_t k;
    qids = '{0, 1, 254, 255, int'(r.qid_lo), int'(r.qid_hi)};
    if (r.qid_lo > 0) qids.push_back(int'(r.qid_lo) - 1);
    if (r.qid_hi < 255) qids.push_back(int'(r.qid_hi) + 1);
    pids = '{0, 1, 62, 63, int'(r.pid_lo), int'(r.pid_hi)};
    if (r.pid_lo > 0) pids.push_back(int'(r.pid_lo) - 1);
    if (r.pid_hi < 63) pids.push_back(int'(r.pid_hi) + 1);
    foreach (qids[q]) begin
      foreach (pids[p]) begin
        k.sa  = r.prefix | ({$urandom, $urandom} & ~prefix_mask(int'(r.plen)));
        k.qid = QidW'(qids[q]);
        k.pid = PidW'(pids[p]);
        env.focus.push_back(k);
      end
    end
  endfunction

  // Keys that leave a prefix chain at every level
  function automatic void add_chain_keys(input acl_env env, input logic [LocFuncW-1:0] base,
                                         input int count);
    key_t k;
    for (int n = 0; n < count; n++) begin
      int depth;
      depth = $urandom_range(64);
      k.sa  = {$urandom, $urandom};
      k.sa  = (base & prefix_mask(depth)) | (k.sa & ~prefix_mask(depth));
      if (depth < 64) k.sa[63-depth] = !base[63-depth];
      if ($urandom_range(9) == 0) k.sa = base;
      k.qid = QidW'($urandom);
      k.pid = PidW'($urandom);
      env.focus.push_back(k);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  // Statuses and visibility of single rules
  task automatic test_basic();
    rule_t a;
    rule_t b;
    main_env.lk_enable = 1'b1;
    main_env.idle(200);
    a = make_rule(1, 64'h2001_0db8_0000_0040, 58, 17, 17, 0, 7);
    b = make_rule(0, 64'h0, 0, 0, 255, 0, 63);
    add_edge_keys(main_env, a);
    add_chain_keys(main_env, a.prefix, 40);
    main_env.add_expect(12, a, StatusOk);
    main_env.idle(100);
    main_env.add_expect(12, a, StatusIndexBusy);
    main_env.del_expect(13, StatusNotFound);
    main_env.commit_batch();
    main_env.idle(300);
    main_env.add_expect(40, b, StatusOk);
    main_env.add_expect(3, make_rule(0, 64'h2001_0db8_0000_0041, 64, 17, 17, 0, 63), StatusOk);
    main_env.commit_batch();
    main_env.idle(300);
    main_env.del_expect(12, StatusOk);
    main_env.idle(100);
    main_env.commit_batch();
    main_env.idle(300);
    main_env.del_expect(40, StatusOk);
    main_env.del_expect(3, StatusOk);
    main_env.commit_batch();
    main_env.idle(300);
    main_env.focus.delete();
    main_env.idle(200);
    main_env.drain();
  endtask

  // Nested and sibling source prefixes from /0 to /64, in both priority orders
  task automatic test_overlap();
    int lens[$];
    logic [LocFuncW-1:0] base;
    rule_t chain[$];
    int at[$];
    lens = '{0, 1, 7, 8, 15, 16, 24, 31, 32, 39, 40, 47, 48, 55, 56, 62, 63, 64};
    base = {$urandom, $urandom};
    foreach (lens[j]) begin
      int qlo, qhi, plo, phi;
      rule_t r;
      pick_range(255, qlo, qhi);
      pick_range(63, plo, phi);
      // The short prefixes get narrow ranges so that longer ones still decide most keys
      if (lens[j] < 16) begin
        qlo = $urandom_range(255);
        qhi = qlo;
      end
      chain.push_back(make_rule(1'($urandom), base, lens[j], qlo, qhi, plo, phi));
      if (lens[j] > 0 && lens[j] % 8 == 0) begin
        r = make_rule(1'($urandom), base ^ (64'd1 << (64 - lens[j])), lens[j], 0, 255, 0, 63);
        chain.push_back(r);
      end
    end
    add_chain_keys(main_env, base, 400);
    foreach (chain[j]) begin
      rule_t r;
      r = chain[j];
      add_edge_keys(main_env, r);
    end
    main_env.lk_enable = 1'b1;
    for (int order = 0; order < 2; order++) begin
      at.delete();
      // Shortest first at the highest priority, then longest first
      foreach (chain[j]) at.push_back(order == 0 ? 4 + 3 * j : 200 - 3 * j);
      foreach (chain[j]) main_env.add_expect(at[j], chain[j], StatusOk);
      main_env.commit_batch();
      main_env.idle(2000);
      // Take the chain apart from the middle outwards, one commit per step
      for (int n = 0; n < chain.size(); n++) begin
        int j;
        j = (chain.size() / 2 + ((n % 2 == 0) ? n / 2 : -(n + 1) / 2) + chain.size()) % chain.size();
        main_env.del_expect(at[j], StatusOk);
        main_env.commit_batch();
        main_env.idle(150);
      end
      main_env.idle(300);
    end
    main_env.drain();
  endtask

  // Rule 0 against rule 255, and neighbours of each
  task automatic test_prio();
    rule_t all_permit;
    rule_t all_deny;
    rule_t one;
    rule_t one_permit;
    key_t  k;
    all_permit        = make_rule(1, 0, 0, 0, 255, 0, 63);
    all_deny          = make_rule(0, 0, 0, 0, 255, 0, 63);
    one               = make_rule(0, {$urandom, $urandom}, 64, 200, 200, 5, 5);
    one_permit        = one;
    one_permit.permit = 1'b1;
    k.sa              = one.prefix;
    k.qid             = 200;
    k.pid             = 5;
    for (int n = 0; n < 20; n++) main_env.focus.push_back(k);
    add_edge_keys(main_env, one);
    add_chain_keys(main_env, one.prefix, 60);
    main_env.lk_enable = 1'b1;
    main_env.add_expect(255, all_permit, StatusOk);
    main_env.commit_batch();
    main_env.idle(400);
    main_env.add_expect(0, one, StatusOk);
    main_env.commit_batch();
    main_env.idle(400);
    main_env.add_expect(128, one_permit, StatusOk);
    main_env.add_expect(254, all_deny, StatusOk);
    main_env.commit_batch();
    main_env.idle(400);
    main_env.del_expect(0, StatusOk);
    main_env.commit_batch();
    main_env.idle(400);
    main_env.add_expect(0, all_deny, StatusOk);
    main_env.add_expect(1, one_permit, StatusOk);
    main_env.commit_batch();
    main_env.idle(400);
    main_env.del_expect(0, StatusOk);
    main_env.del_expect(128, StatusOk);
    main_env.commit_batch();
    main_env.idle(400);
    main_env.del_expect(254, StatusOk);
    main_env.del_expect(1, StatusOk);
    main_env.commit_batch();
    main_env.idle(400);
    main_env.del_expect(255, StatusOk);
    main_env.commit_batch();
    main_env.idle(200);
    main_env.drain();
  endtask

  // Every rule index live at once
  task automatic test_all_rules();
    int order[NumAclRules];
    build_sources(220);
    foreach (order[i]) order[i] = i;
    order.shuffle();
    main_env.lk_enable = 1'b1;
    for (int n = 0; n < NumAclRules; n++) begin
      rule_t r;
      r = random_rule();
      // Narrow ranges up front, so that lookups reach the low priorities; a catch-all at the bottom
      if (order[n] < 192 && r.qid_lo == 0 && r.qid_hi == 255) r.qid_hi = QidW'($urandom_range(255));
      if (order[n] == NumAclRules - 1) r = make_rule(1'($urandom), 0, 0, 0, 255, 0, 63);
      main_env.add_expect(order[n], r, StatusOk);
      if (n % 64 == 63) main_env.commit_batch();
    end
    main_env.commit_batch();
    if (main_env.model.live.count() != NumAclRules) main_env.error("not every rule is live");
    main_env.idle(6000);
    for (int n = 0; n < 6; n++) begin
      main_env.add_expect($urandom_range(NumAclRules - 1), random_rule(), StatusIndexBusy);
    end
    begin
      int hit;
      hit = 0;
      foreach (main_env.rule_hits[i]) if (main_env.rule_hits[i] != 0) hit++;
      $display("INFO main: %0d of 256 rules decided at least one lookup", hit);
    end
    order.shuffle();
    for (int n = 0; n < NumAclRules; n++) begin
      main_env.del_expect(order[n], StatusOk);
      if (n % 50 == 49) begin
        main_env.commit_batch();
        main_env.idle(200);
      end
    end
    main_env.commit_batch();
    main_env.idle(300);
    main_env.drain();
  endtask

  // Range edges: queues 0 and 255, producers 0 and 63, and the fan-in edge
  task automatic test_ranges();
    int fanins[$];
    rule_t r;
    fanins = '{1, 2, 3, 8, 16, 33, 63, 64};
    main_env.lk_enable = 1'b1;
    r = make_rule(1, 0, 0, 0, 255, 0, 0);
    main_env.add_expect(10, r, StatusOk);
    add_edge_keys(main_env, r);
    r = make_rule(0, 0, 0, 0, 255, 63, 63);
    main_env.add_expect(11, r, StatusOk);
    add_edge_keys(main_env, r);
    foreach (fanins[k]) begin
      logic [LocFuncW-1:0] p;
      p = {16'h2001, 16'h0db8, 16'(k), 16'h0};
      r = make_rule(1, p, 48, 0, 255, 0, fanins[k] - 1);
      main_env.add_expect(20 + k, r, StatusOk);
      add_edge_keys(main_env, r);
      if (fanins[k] < 64) begin
        r = make_rule(0, p, 48, 0, 255, fanins[k], 63);
        main_env.add_expect(40 + k, r, StatusOk);
      end
    end
    r = make_rule(1, 64'h2001_0db8_0000_0000, 32, 0, 0, 0, 63);
    main_env.add_expect(30, r, StatusOk);
    add_edge_keys(main_env, r);
    r = make_rule(1, 64'h2001_0db8_0000_0000, 32, 255, 255, 0, 63);
    main_env.add_expect(31, r, StatusOk);
    add_edge_keys(main_env, r);
    r = make_rule(0, 64'h2001_0db8_0000_0000, 32, 17, 17, 0, 63);
    main_env.add_expect(32, r, StatusOk);
    add_edge_keys(main_env, r);
    r = make_rule(0, 0, 0, 128, 255, 1, 62);
    main_env.add_expect(50, r, StatusOk);
    add_edge_keys(main_env, r);
    r = make_rule(1, 64'h2001_0db8_0000_0000, 32, 0, 255, 0, 63);
    main_env.add_expect(60, r, StatusOk);
    main_env.commit_batch();
    main_env.idle(6000);
    foreach (fanins[k]) begin
      main_env.del_expect(20 + k, StatusOk);
      if (fanins[k] < 64) main_env.del_expect(40 + k, StatusOk);
      main_env.commit_batch();
      main_env.idle(400);
    end
    main_env.del_expect(10, StatusOk);
    main_env.del_expect(50, StatusOk);
    main_env.commit_batch();
    main_env.idle(2000);
    main_env.drain();
  endtask

  // Busy and missing indices
  task automatic test_busy();
    rule_t r;
    rule_t wide;
    r    = make_rule(1, 64'hfd00_1234_5678_0000, 48, 3, 9, 0, 15);
    wide = make_rule(0, 64'hfd00_1234_0000_0000, 32, 0, 255, 0, 63);
    add_edge_keys(main_env, r);
    add_chain_keys(main_env, r.prefix, 80);
    main_env.lk_enable = 1'b1;
    main_env.del_expect(200, StatusNotFound);
    main_env.add_expect(5, r, StatusOk);
    main_env.add_expect(5, wide, StatusIndexBusy);  // pending in this batch
    main_env.add_expect(7, wide, StatusOk);
    main_env.commit_batch();
    main_env.idle(300);
    main_env.add_expect(5, r, StatusIndexBusy);  // live
    main_env.del_expect(5, StatusOk);
    main_env.add_expect(5, r, StatusIndexBusy);  // deleted in this batch
    main_env.del_expect(5, StatusNotFound);  // no longer pending
    main_env.idle(200);
    main_env.commit_batch();
    main_env.idle(300);
    main_env.add_expect(5, r, StatusOk);  // free after the commit
    main_env.commit_batch();
    main_env.idle(300);
    // Added and deleted in one batch: never live, and busy until the commit
    main_env.add_expect(6, wide, StatusOk);
    main_env.del_expect(6, StatusOk);
    main_env.add_expect(6, r, StatusIndexBusy);
    main_env.del_expect(6, StatusNotFound);
    main_env.commit_batch();
    main_env.idle(300);
    main_env.add_expect(6, wide, StatusOk);
    main_env.commit_batch();
    main_env.idle(300);
    main_env.del_expect(5, StatusOk);
    main_env.del_expect(6, StatusOk);
    main_env.del_expect(7, StatusOk);
    main_env.del_expect(7, StatusNotFound);
    main_env.commit_batch();
    main_env.idle(300);
    main_env.drain();
  endtask

  // A rule moved in one batch, with lookups across every commit
  task automatic test_move();
    rule_t moved;
    int at;
    logic [LocFuncW-1:0] p;
    p = {$urandom, 32'h0};
    moved = make_rule(1, p, 48, 10, 20, 0, 7);
    main_env.add_expect(150, make_rule(1, p, 40, 0, 255, 0, 63), StatusOk);
    main_env.add_expect(250, make_rule(0, 0, 0, 0, 255, 0, 63), StatusOk);
    at = 40;
    main_env.add_expect(at, moved, StatusOk);
    main_env.commit_batch();
    add_edge_keys(main_env, moved);
    add_chain_keys(main_env, moved.prefix, 40);
    main_env.lk_enable = 1'b1;
    for (int n = 0; n < 40; n++) begin
      int to;
      do to = $urandom_range(149); while (!main_env.model.index_free(to));
      moved.permit = !moved.permit;
      if (n % 2 == 0) begin
        main_env.add_expect(to, moved, StatusOk);
        main_env.del_expect(at, StatusOk);
      end else begin
        main_env.del_expect(at, StatusOk);
        main_env.add_expect(to, moved, StatusOk);
      end
      main_env.idle($urandom_range(20));
      main_env.commit_batch();
      at = to;
      main_env.idle($urandom_range(40));
    end
    main_env.drain();
  endtask

  // Commits at every phase against lookups that are spread over the whole pipeline
  task automatic test_commit_mid();
    int lens[$];
    logic [LocFuncW-1:0] base;
    lens = '{0, 8, 16, 24, 32, 40, 44, 48, 52, 56, 60, 62, 63, 64};
    base = {$urandom, $urandom};
    foreach (lens[j]) begin
      main_env.add_expect(100 + j, make_rule(1'(j), base, lens[j], 0, 255, 0, 63), StatusOk);
    end
    main_env.commit_batch();
    add_chain_keys(main_env, base, 300);
    main_env.lk_enable = 1'b1;
    main_env.idle(100);
    for (int round = 0; round < 50; round++) begin
      int changes;
      changes = $urandom_range(3, 1);
      for (int c = 0; c < changes; c++) begin
        if ($urandom_range(1) == 0 && main_env.model.pend.count() > 4) begin
          main_env.del_expect(pending_index(main_env), StatusOk);
        end else begin
          int to;
          int len;
          int qlo, qhi;
          do to = $urandom_range(NumAclRules - 1); while (!main_env.model.index_free(to));
          len = lens[$urandom_range(lens.size()-1)];
          pick_range(255, qlo, qhi);
          main_env.add_expect(to, make_rule(1'($urandom), base, len, qlo, qhi, 0, 63), StatusOk);
        end
      end
      main_env.idle($urandom_range(16));
      main_env.commit_batch();
    end
    main_env.drain();

    // One lookup alone in the pipeline, and the commit 0 to 16 cycles behind it. The rule that decides
    // the lookup is replaced in the pending version, so the two versions give different results.
    for (int delay = 0; delay <= 16; delay++) begin
      key_t k;
      pna_acl_res_t deciding;
      int to;
      k = main_env.focus[$urandom_range(main_env.focus.size()-1)];
      deciding = main_env.model.pend.lookup(k);
      do to = $urandom_range(NumAclRules - 1); while (!main_env.model.index_free(to));
      if (deciding.match) begin
        rule_t r;
        r = main_env.model.pend.rule[deciding.rule];
        r.permit = !r.permit;
        main_env.del_expect(int'(deciding.rule), StatusOk);
        main_env.add_expect(to, r, StatusOk);
      end else begin
        main_env.add_expect(to, make_rule(1, k.sa, 64, 0, 255, 0, 63), StatusOk);
      end
      main_env.focus.delete();
      main_env.focus.push_back(k);
      main_env.lk_single = 1;
      while (main_env.outstanding.size() == 0) @(negedge main_if.clk);
      main_env.idle(delay);
      main_env.commit_batch();
      main_env.idle(20);
      add_chain_keys(main_env, base, 300);
    end
  endtask

  // Random commands with commits, lookups at full cadence. span limits the rule indices used.
  task automatic test_random(input acl_env env, input int commands, input int sources,
                             input int span = NumAclRules);
    pna_status_e got;
    build_sources(sources);
    env.lk_enable = 1'b1;
    void'($value$plusargs("commands=%d", commands));
    for (int n = 0; n < commands; n++) begin
      int r;
      r = $urandom_range(99);
      if (n % 500 == 0) env.lk_rate = ($urandom_range(3) == 0) ? 40 : 100;
      if (r < 4) begin
        env.idle($urandom_range(8));
        env.commit_batch();
      end else if (r < 54) begin
        env.add(($urandom_range(99) < 75) ? free_index(env, span) : $urandom_range(span - 1),
                random_rule(), got);
      end else begin
        env.del(($urandom_range(99) < 75) ? pending_index(env, span) : $urandom_range(span - 1),
                got);
      end
    end
    env.commit_batch();
    env.idle(500);
    for (int i = 0; i < NumAclRules; i++) begin
      if (env.model.pend.valid[i]) env.del(i, got);
    end
    env.commit_batch();
    if (env.model.live.count() != 0) env.error("rules left after deleting all");
    env.idle(300);
    env.drain();
  endtask

  // A prefix that leaves the pending version and comes back in the same batch, with prefixes above and
  // below it changing at the same time
  task automatic test_revive();
    logic [LocFuncW-1:0] base;
    rule_t upper, mid, lower, deep;
    base  = {$urandom, $urandom};
    upper = make_rule(1, base, 24, 0, 255, 0, 63);
    mid   = make_rule(1, base, 40, 0, 127, 0, 63);
    lower = make_rule(1, base, 52, 0, 255, 0, 31);
    deep  = make_rule(1, base, 60, 0, 255, 0, 63);
    add_chain_keys(main_env, base, 300);
    add_edge_keys(main_env, mid);
    add_edge_keys(main_env, lower);
    main_env.lk_enable = 1'b1;
    for (int round = 0; round < 4; round++) begin
      rule_t r;
      // One rule on the middle prefix
      main_env.add_expect(10, mid, StatusOk);
      main_env.commit_batch();
      main_env.idle(200);
      // Its only rule goes, another takes the prefix, and a longer prefix arrives
      main_env.del_expect(10, StatusOk);
      r = mid;
      r.permit = 1'b0;
      r.qid_lo = 64;
      r.qid_hi = 255;
      main_env.add_expect(20, r, StatusOk);
      main_env.add_expect(30 - round, lower, StatusOk);
      main_env.commit_batch();
      main_env.idle(200);
      // Both prefixes emptied and refilled, a shorter one added, in a shuffled order
      if (round % 2 == 0) begin
        main_env.add_expect(40, upper, StatusOk);
        main_env.del_expect(20, StatusOk);
        main_env.del_expect(30 - round, StatusOk);
      end else begin
        main_env.del_expect(30 - round, StatusOk);
        main_env.del_expect(20, StatusOk);
        main_env.add_expect(40, upper, StatusOk);
      end
      r = lower;
      r.permit = 1'b0;
      main_env.add_expect(50, r, StatusOk);
      r = mid;
      r.pid_hi = 7;
      main_env.add_expect(3 + round, r, StatusOk);
      main_env.commit_batch();
      main_env.idle(200);
      // A new prefix added and dropped in one batch, then taken by another rule
      main_env.add_expect(60, deep, StatusOk);
      main_env.del_expect(60, StatusOk);
      r = deep;
      r.permit = 1'b0;
      main_env.add_expect(61, r, StatusOk);
      main_env.del_expect(50, StatusOk);
      main_env.commit_batch();
      main_env.idle(200);
      // Everything out
      main_env.del_expect(3 + round, StatusOk);
      main_env.del_expect(40, StatusOk);
      main_env.del_expect(61, StatusOk);
      main_env.commit_batch();
      main_env.idle(200);
    end
    main_env.drain();
  endtask

  // A command taken in the cycle of reclaim_done_o, after a commit that carried a delete. The
  // command reads the masks after the reclaim, so the deleted index is free again.
  task automatic commit_with_cmd(input bit del, input int i, input rule_t r,
                                 output pna_status_e got);
    fork
      main_env.commit_batch();
      begin
        do @(negedge main_if.clk); while (main_if.reclaim_done !== 1'b1);
        // The reclaim counts for this command, whichever thread sees it first
        main_env.model.reclaimed();
        if (del) main_env.del(i, got, 1'b1);
        else main_env.add(i, r, got, 1'b1);
      end
    join
  endtask

  task automatic test_reclaim_cmd();
    rule_t a;
    rule_t b;
    pna_status_e got;
    a = make_rule(1, 64'hfd00_0042_0000_0000, 40, 0, 255, 0, 63);
    b = make_rule(0, 64'hfd00_0042_0000_0000, 48, 8, 15, 0, 63);
    add_edge_keys(main_env, a);
    add_edge_keys(main_env, b);
    add_chain_keys(main_env, a.prefix, 60);
    main_env.lk_enable = 1'b1;
    main_env.idle(100);
    for (int round = 0; round < 3; round++) begin
      // Both live, then 5 deleted and added back in the reclaim cycle
      main_env.add_expect(5, a, StatusOk);
      main_env.add_expect(7, b, StatusOk);
      main_env.commit_batch();
      main_env.idle(100);
      main_env.del_expect(5, StatusOk);
      commit_with_cmd(1'b0, 5, a, got);
      if (got != StatusOk)
        main_env.error($sformatf("acl_add 5 in the reclaim cycle: %s", got.name()));
      main_env.idle(50);

      // 5 deleted again, and 7 deleted in the reclaim cycle
      main_env.commit_batch();
      main_env.idle(100);
      main_env.del_expect(5, StatusOk);
      commit_with_cmd(1'b1, 7, b, got);
      if (got != StatusOk)
        main_env.error($sformatf("acl_del 7 in the reclaim cycle: %s", got.name()));
      main_env.add_expect(7, b, StatusIndexBusy);
      main_env.commit_batch();
      main_env.idle(100);
    end
    main_env.drain();
  endtask

  // Many prefixes that end within a few bits of each other under one base, at every depth: a dozen
  // lengths from w + 1 to w + 6 below each /w, and sixteen /56 under one /52
  task automatic test_dense_node();
    int windows[$];
    int at;
    windows = '{10, 16, 22, 28, 34, 40, 46, 52, 58};
    at = 0;
    main_env.lk_enable = 1'b1;
    foreach (windows[k]) begin
      logic [LocFuncW-1:0] base;
      source_t seen[$];
      base = {$urandom, $urandom};
      add_chain_keys(main_env, base, 40);
      while (seen.size() < 12) begin
        source_t s;
        int len;
        len = windows[k] + $urandom_range(6, 1);
        if (len > 64) len = 64;
        s.plen = PlenW'(len);
        s.prefix = ((base & prefix_mask(windows[k])) |
                    ({$urandom, $urandom} & ~prefix_mask(windows[k]))) & prefix_mask(len);
        if (!(s inside {seen})) begin
          int qlo, qhi;
          seen.push_back(s);
          pick_range(255, qlo, qhi);
          main_env.add_expect(at, make_rule(1'($urandom), s.prefix, len, qlo, qhi, 0, 63),
                              StatusOk);
          at++;
        end
      end
      main_env.commit_batch();
      main_env.idle(300);
    end
    begin
      logic [LocFuncW-1:0] base;
      base = {$urandom, 20'($urandom), 12'h000};
      add_chain_keys(main_env, base, 60);
      for (int n = 0; n < 16; n++) begin
        main_env.add_expect(at, make_rule(1'(n), base | (64'(n) << 8), 56, 0, 255, 0, 63),
                            StatusOk);
        at++;
      end
      main_env.commit_batch();
      main_env.idle(2000);
    end
    for (int i = 0; i < at; i++) begin
      main_env.del_expect(i, StatusOk);
      if (i % 40 == 39) main_env.commit_batch();
    end
    main_env.commit_batch();
    main_env.idle(300);
    main_env.drain();
  endtask

  // Hosts in many racks under one site: three /64 in each of 33 /58 under one /52, then changes and
  // deletes inside that subtree with commits between them
  task automatic test_wide_node();
    logic [LocFuncW-1:0] site;
    logic [LocFuncW-1:0] host [$];
    site = {$urandom, 20'($urandom), 12'h000};
    add_chain_keys(main_env, site, 200);
    main_env.lk_enable = 1'b1;
    for (int rack = 0; rack < 33; rack++) begin
      for (int n = 0; n < 3; n++) begin
        logic [LocFuncW-1:0] p;
        p = site | (64'(rack) << 6) | 64'((n * 21 + rack) % 64);
        host.push_back(p);
        main_env.add_expect(host.size() - 1, make_rule(1'(n), p, 64, 0, 255, 0, 63), StatusOk);
      end
    end
    main_env.commit_batch();
    main_env.idle(1000);
    for (int round = 0; round < 8; round++) begin
      int victim;
      victim = $urandom_range(host.size() - 1);
      main_env.del_expect(victim, StatusOk);
      main_env.commit_batch();
      main_env.add_expect(victim, make_rule(1, host[victim], 64, 0, 255, 0, 63), StatusOk);
      main_env.commit_batch();
      main_env.idle(200);
    end
    for (int i = 0; i < host.size(); i++) begin
      main_env.del_expect(i, StatusOk);
      if (i % 20 == 19) main_env.commit_batch();
    end
    main_env.commit_batch();
    main_env.idle(300);
    main_env.drain();
  endtask

  // Resets in the middle of commands, reclaims and lookups, then lookups from the first cycle
  task automatic test_reset();
    build_sources(40);
    for (int round = 0; round < 16; round++) begin
      int kind;
      pna_status_e got;
      kind = round % 4;
      // A table to lose
      main_env.lk_enable = 1'b1;
      for (int n = 0; n < 8; n++) main_env.add(free_index(main_env), random_rule(), got);
      main_env.commit_batch();
      main_env.idle(50);
      for (int n = 0; n < 3; n++) main_env.add(free_index(main_env), random_rule(), got);
      fork
        begin
          pna_status_e status;
          unique case (kind)
            0: main_env.add(free_index(main_env), random_rule(), status);
            1: main_env.del(pending_index(main_env), status);
            2: main_env.commit_batch();
            default: main_env.idle(60);
          endcase
        end
      join_none
      main_env.idle($urandom_range(kind == 2 ? 60 : 30));
      main_env.assert_reset();
      main_env.idle($urandom_range(6, 1));
      // Keys aimed at the rules that were there; nothing may match after the walk
      foreach (main_env.pool[i]) begin
        key_t k;
        k = main_env.aim(main_env.pool[i]);
        main_env.focus.push_back(k);
      end
      main_env.lk_enable = 1'b1;
      main_env.release_reset();
      main_env.idle(100);
      main_env.focus.delete();
      // Command in the first cycles after the walk
      main_env.add(free_index(main_env), random_rule(), got);
      main_env.commit_batch();
      main_env.idle(200);
    end
    main_env.drain();
  endtask

  // Source prefixes that are hard for a trie, 256 rules in all: a /52 with ten /56 under it, racks of a
  // /58 and three /64 hosts under another /52, a chain from /0 to /64 through one of the /56, and hosts
  // over the whole space
  logic [LocFuncW-1:0] shape_chain;
  logic [LocFuncW-1:0] shape_rack;

  function automatic void push_source(input logic [LocFuncW-1:0] p, input int len);
    src_prefix.push_back(p & prefix_mask(len));
    src_len.push_back(len);
  endfunction

  function automatic void build_shapes();
    logic [LocFuncW-1:0] site;
    logic [LocFuncW-1:0] racks;
    int nibble[$];
    src_prefix.delete();
    src_len.delete();

    // Ten /56 under one /52
    site = {$urandom, 20'($urandom), 12'h000};
    push_source(site, 52);
    for (int n = 0; n < 16; n++) nibble.push_back(n);
    nibble.shuffle();
    for (int n = 0; n < 10; n++) push_source(site | (64'(nibble[n]) << 8), 56);

    // Racks
    racks = {$urandom, 20'($urandom), 12'h000};
    for (int rack = 0; rack < 28; rack++) begin
      push_source(racks | (64'(rack) << 6), 58);
      for (int n = 0; n < 3; n++) begin
        push_source(racks | (64'(rack) << 6) | 64'((n * 21 + rack) % 64), 64);
      end
    end
    shape_rack  = racks | (64'(5) << 6);

    // Chain
    shape_chain = site | (64'(nibble[0]) << 8) | 64'($urandom_range(255));
    for (int len = 0; len <= 64; len++) push_source(shape_chain, len);

    // Hosts
    while (src_prefix.size() < NumAclRules) push_source({$urandom, $urandom}, 64);
  endfunction

  // Short prefixes get narrow qid ranges, so that they leave most keys to the longer ones
  function automatic rule_t shape_rule(input int j);
    int qlo, qhi, plo, phi;
    pick_range(255, qlo, qhi);
    pick_range(63, plo, phi);
    if (src_len[j] < 40) begin
      qlo = $urandom_range(255);
      qhi = qlo + $urandom_range(3);
      if (qhi > 255) qhi = 255;
    end
    return make_rule(1'($urandom), src_prefix[j], src_len[j], qlo, qhi, plo, phi);
  endfunction

  // All 256 rules live, then deleted and added again in batches of 64 at shuffled indices
  task automatic test_every_shape();
    int    order [NumAclRules];
    rule_t rules [NumAclRules];
    int    batches;
    batches = 4;
    void'($value$plusargs("batches=%d", batches));
    build_shapes();
    foreach (order[n]) order[n] = n;
    order.shuffle();
    foreach (rules[n]) rules[n] = shape_rule(n);
    add_chain_keys(main_env, shape_chain, 200);
    add_chain_keys(main_env, shape_rack, 100);
    main_env.focus_rate = 30;
    main_env.lk_enable  = 1'b1;

    for (int n = 0; n < NumAclRules; n++) begin
      main_env.add_expect(order[n], rules[n], StatusOk);
      if (n % 64 == 63) main_env.commit_batch();
    end
    if (main_env.model.live.count() != NumAclRules) main_env.error("not every rule is live");
    main_env.idle(1000);

    for (int b = 0; b < batches; b++) begin
      int at[$];
      at.delete();
      for (int k = 0; k < 64; k++) at.push_back(order[(b*64+k)%NumAclRules]);
      foreach (at[k]) main_env.del_expect(at[k], StatusOk);
      main_env.commit_batch();
      main_env.idle(100);
      at.shuffle();
      for (int k = 0; k < 64; k++) begin
        int n;
        n        = (b * 64 + k) % NumAclRules;
        order[n] = at[k];
        main_env.add_expect(order[n], rules[n], StatusOk);
      end
      main_env.commit_batch();
      if (main_env.model.live.count() != NumAclRules) main_env.error("not every rule is live");
      main_env.idle(300);
    end

    for (int n = 0; n < NumAclRules; n++) main_env.del_expect(order[n], StatusOk);
    main_env.commit_batch();
    if (main_env.model.live.count() != 0) main_env.error("rules left after deleting all");
    main_env.idle(200);
    main_env.drain();
  endtask

  // Batches of adds at free indices, deletes, moves to a free index and adds at an index deleted in the
  // same batch, each batch committed and reclaimed
  task automatic test_churn();
    int batches;
    pna_status_e got;
    batches = 40;
    void'($value$plusargs("batches=%d", batches));
    build_sources(64);
    main_env.lk_enable = 1'b1;
    for (int n = 0; n < 40; n++) main_env.add_expect(free_index(main_env), random_rule(), StatusOk);
    main_env.commit_batch();

    for (int b = 0; b < batches; b++) begin
      int ops;
      int deleted[$];
      deleted.delete();
      ops = $urandom_range(8, 3);
      for (int o = 0; o < ops; o++) begin
        int kind;
        kind = $urandom_range(99);
        if (kind < 30) begin
          main_env.add_expect(free_index(main_env), random_rule(), StatusOk);
        end else if (kind < 55 && main_env.model.pend.count() > 8) begin
          int i;
          i = pending_index(main_env);
          main_env.del_expect(i, StatusOk);
          deleted.push_back(i);
        end else if (kind < 80 && main_env.model.pend.count() > 0) begin
          // Move, in either order
          int from;
          int to;
          rule_t r;
          from = pending_index(main_env);
          to   = free_index(main_env);
          r    = main_env.model.pend.rule[from];
          if ($urandom_range(1) == 0) r.permit = !r.permit;
          if ($urandom_range(1) == 0) begin
            main_env.add_expect(to, r, StatusOk);
            main_env.del_expect(from, StatusOk);
          end else begin
            main_env.del_expect(from, StatusOk);
            main_env.add_expect(to, r, StatusOk);
          end
          deleted.push_back(from);
        end else if (kind < 92 && deleted.size() != 0) begin
          main_env.add_expect(deleted[$urandom_range(deleted.size()-1)], random_rule(),
                              StatusIndexBusy);
        end else if ($urandom_range(1) == 0) begin
          main_env.add($urandom_range(NumAclRules - 1), random_rule(), got);
        end else begin
          main_env.del($urandom_range(NumAclRules - 1), got);
        end
      end
      main_env.idle($urandom_range(30));
      main_env.commit_batch();
    end

    for (int i = 0; i < NumAclRules; i++) begin
      if (main_env.model.pend.valid[i]) main_env.del_expect(i, StatusOk);
    end
    main_env.commit_batch();
    if (main_env.model.live.count() != 0) main_env.error("rules left after deleting all");
    main_env.idle(200);
    main_env.drain();
    if (main_env.n_lookups < 2000) begin
      main_env.error($sformatf("only %0d lookups checked", main_env.n_lookups));
    end
  endtask

  // Cycles from an accepted acl_add to its result, with lookups at full cadence, with none, and with
  // lookups in half the allowed cycles at random
  task automatic test_add_time();
    longint times  [3] [$];
    longint deletes[$];
    string  label  [3];
    label = '{"full lookup load", "no lookups", "half lookup load"};
    build_sources(32);
    for (int pass = 0; pass < 3; pass++) begin
      main_env.drain();
      main_env.lk_enable = (pass != 1);
      main_env.lk_rate   = (pass == 2) ? 50 : 100;
      main_env.idle(20);
      for (int n = 0; n < 12; n++) begin
        main_env.add_expect(free_index(main_env), random_rule(), StatusOk);
        times[pass].push_back(main_env.cmd_last);
      end
      for (int n = 0; n < 4; n++) begin
        main_env.del_expect(pending_index(main_env), StatusOk);
        deletes.push_back(main_env.cmd_last);
      end
      main_env.commit_batch();
    end
    main_env.lk_enable = 1'b1;
    main_env.lk_rate   = 100;
    main_env.idle(200);
    main_env.drain();

    for (int pass = 0; pass < 3; pass++) begin
      longint low;
      longint high;
      longint sum;
      low  = times[pass][0];
      high = 0;
      sum  = 0;
      for (int n = 0; n < times[pass].size(); n++) begin
        if (times[pass][n] < low) low = times[pass][n];
        if (times[pass][n] > high) high = times[pass][n];
        sum += times[pass][n];
      end
      $display("INFO main: acl_add with %s: %0d to %0d cycles, %0d on average over %0d adds",
               label[pass], low, high, sum / times[pass].size(), times[pass].size());
      if (high > AddTimeLimit) begin
        main_env.error(
            $sformatf(
            "acl_add took %0d cycles with %s, the limit is %0d", high, label[pass], AddTimeLimit));
      end
    end
    begin
      longint high;
      high = 0;
      foreach (deletes[n]) if (deletes[n] > high) high = deletes[n];
      $display("INFO main: acl_del: at most %0d cycles over %0d deletes", high, deletes.size());
    end
  endtask

  // Keys at a prefix's edge: the prefix with zeros and with ones past it, and the prefix with its last
  // bit inverted
  function automatic void add_prefix_keys(input acl_env env, input logic [LocFuncW-1:0] prefix,
                                          input int len, input int qid);
    key_t k;
    k.qid = QidW'(qid);
    k.pid = PidW'($urandom);
    k.sa  = prefix;
    env.focus.push_back(k);
    k.sa = prefix | ~prefix_mask(len);
    env.focus.push_back(k);
    if (len > 0) begin
      k.sa = prefix ^ (64'd1 << (64 - len));
      env.focus.push_back(k);
      k.sa = (prefix | ({$urandom, $urandom} & ~prefix_mask(len))) ^ (64'd1 << (64 - len));
      env.focus.push_back(k);
    end
  endfunction

  // Prefixes that end on the chunk boundaries (/6 to /60) and one bit either side, inside the last
  // 4-bit chunk (/61 to /64), and /0. Three passes: a random base with the longest prefix first; a base
  // of all ones, each prefix and its sibling in its own queue at random priorities; and a base of all
  // zeros with the shortest prefix first, each in its own queue.
  task automatic test_chunk_edges();
    int lens[$];
    lens.push_back(0);
    for (int c = 1; c <= 10; c++) begin
      lens.push_back(6 * c - 1);
      lens.push_back(6 * c);
      lens.push_back(6 * c + 1);
    end
    lens.push_back(62);
    lens.push_back(63);
    lens.push_back(64);
    main_env.focus_rate = 85;
    main_env.lk_enable  = 1'b1;

    for (int pass = 0; pass < 3; pass++) begin
      logic [LocFuncW-1:0] base;
      rule_t rules[$];
      int at[$];
      rules.delete();
      at.delete();
      unique case (pass)
        0: base = {$urandom, $urandom};
        1: base = '1;
        default: base = '0;
      endcase
      main_env.focus.delete();
      add_chain_keys(main_env, base, 200);
      if (pass != 0) begin
        foreach (main_env.focus[n]) main_env.focus[n].qid = QidW'($urandom_range(2 * lens.size()));
      end
      foreach (lens[j]) begin
        logic [LocFuncW-1:0] p;
        p = base & prefix_mask(lens[j]);
        if (pass == 0) begin
          rules.push_back(make_rule(1'(j), p, lens[j], 0, 255, 0, 63));
          add_prefix_keys(main_env, p, lens[j], $urandom_range(255));
        end else begin
          rules.push_back(make_rule(1'($urandom), p, lens[j], 2 * j, 2 * j, 0, 63));
          add_prefix_keys(main_env, p, lens[j], 2 * j);
          add_prefix_keys(main_env, p, lens[j], 2 * j + 1);
        end
        if (pass == 1 && lens[j] > 0) begin
          p = p ^ (64'd1 << (64 - lens[j]));
          rules.push_back(make_rule(1'($urandom), p, lens[j], 2 * j + 1, 2 * j + 1, 0, 63));
          add_prefix_keys(main_env, p, lens[j], 2 * j + 1);
        end
      end
      foreach (rules[j]) at.push_back(pass == 0 ? 200 - j : pass == 2 ? 10 + j : j);
      if (pass == 1) at.shuffle();
      // Commits along the way, so that the lookups during the adds meet a growing table
      foreach (rules[j]) begin
        main_env.add_expect(at[j], rules[j], StatusOk);
        if (j % 8 == 7) main_env.commit_batch();
      end
      main_env.commit_batch();
      main_env.idle(4000);
      foreach (at[j]) main_env.del_expect(at[j], StatusOk);
      main_env.commit_batch();
      main_env.idle(200);
    end
    main_env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    ticks         = 0;
    main_if.rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = MaxCyclesDefault;
    void'($urandom(seed));
    main_env = new(main_if, "main");
    main_env.drive_idle();
    fork
      main_env.run();
    join_none
    main_env.reset();

    case (test_name)
      "basic":        test_basic();
      "overlap":      test_overlap();
      "prio":         test_prio();
      "all_rules":    test_all_rules();
      "ranges":       test_ranges();
      "busy":         test_busy();
      "move":         test_move();
      "revive":       test_revive();
      "dense_node":   test_dense_node();
      "wide_node":    test_wide_node();
      "commit_mid":   test_commit_mid();
      "random":       test_random(main_env, 1500, 48);
      "random_dense": test_random(main_env, 800, 10, 24);
      "reset":        test_reset();
      "every_shape":  test_every_shape();
      "churn":        test_churn();
      "add_time":     test_add_time();
      "chunk_edges":  test_chunk_edges();
      "reclaim_cmd":  test_reclaim_cmd();
      default:        fail($sformatf("unknown test %s", test_name));
    endcase

    main_env.report();
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
