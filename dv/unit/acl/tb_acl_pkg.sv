// Reference rule lists of the producer ACL and the environment that drives one pna_acl instance.
package tb_acl_pkg;

  import pna_pkg::*;

  localparam int unsigned Latency = 15;  // lookup to result, exactly
  localparam int unsigned InitLimit = 4096;  // reset release to the end of the walk
  localparam int unsigned HangLimit = 20000;  // a command or reclaim that takes longer has hung
  localparam int unsigned PoolSize = 512;  // rules remembered for picking lookup keys

  string test_name = "none";

  function automatic void fail(input string msg);
    $display("FAIL %s: %s", test_name, msg);
    $fatal(1, "FAIL %s", test_name);
  endfunction

  function automatic logic [LocFuncW-1:0] prefix_mask(input int len);
    return (len == 0) ? '0 : ~(64'hffff_ffff_ffff_ffff >> len);
  endfunction

  // ---------------------------------------------------------------------------
  // RULES AND KEYS
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                permit;
    logic [LocFuncW-1:0] prefix;
    logic [PlenW-1:0]    plen;
    logic [QidW-1:0]     qid_lo;
    logic [QidW-1:0]     qid_hi;
    logic [PidW-1:0]     pid_lo;
    logic [PidW-1:0]     pid_hi;
  } rule_t;

  typedef struct packed {
    logic [PlenW-1:0]    plen;
    logic [LocFuncW-1:0] prefix;
  } source_t;

  typedef struct packed {
    logic [LocFuncW-1:0] sa;
    logic [QidW-1:0]     qid;
    logic [PidW-1:0]     pid;
  } key_t;

  function automatic pna_acl_cmd_t noise_cmd();
    logic [$bits(pna_acl_cmd_t)-1:0] bits;
    bits = $bits(pna_acl_cmd_t)'({$urandom, $urandom, $urandom, $urandom});
    return pna_acl_cmd_t'(bits);
  endfunction

  function automatic bit rule_matches(input rule_t r, input key_t k);
    return ((k.sa & prefix_mask(int'(r.plen))) == r.prefix) && (k.qid >= r.qid_lo) &&
        (k.qid <= r.qid_hi) && (k.pid >= r.pid_lo) && (k.pid <= r.pid_hi);
  endfunction

  function automatic rule_t make_rule(input bit permit, input logic [LocFuncW-1:0] prefix,
                                      input int plen, input int qid_lo, input int qid_hi,
                                      input int pid_lo, input int pid_hi);
    rule_t r;
    r.permit = permit;
    r.plen   = PlenW'(plen);
    r.prefix = prefix & prefix_mask(plen);
    r.qid_lo = QidW'(qid_lo);
    r.qid_hi = QidW'(qid_hi);
    r.pid_lo = PidW'(pid_lo);
    r.pid_hi = PidW'(pid_hi);
    return r;
  endfunction

  function automatic string rule_text(input rule_t r);
    string action;
    action = r.permit ? "permit" : "deny";
    return $sformatf(
        "%s %h/%0d qid %0d-%0d pid %0d-%0d",
        action,
        r.prefix,
        r.plen,
        r.qid_lo,
        r.qid_hi,
        r.pid_lo,
        r.pid_hi
    );
  endfunction

  // ---------------------------------------------------------------------------
  // ONE TABLE VERSION
  // ---------------------------------------------------------------------------
  // A plain list in priority order, searched from rule 0
  class rule_list;
    bit    valid[NumAclRules];
    rule_t rule [NumAclRules];

    function void clear();
      foreach (valid[i]) valid[i] = 1'b0;
    endfunction

    function pna_acl_res_t lookup(input key_t k);
      pna_acl_res_t res;
      res = '0;
      for (int i = 0; i < NumAclRules; i++) begin
        if (valid[i] && rule_matches(rule[i], k)) begin
          res.match  = 1'b1;
          res.permit = rule[i].permit;
          res.rule   = RuleW'(i);
          return res;
        end
      end
      return res;
    endfunction

    function void copy_from(input rule_list other);
      valid = other.valid;
      rule  = other.rule;
    endfunction

    function int count();
      int n;
      n = 0;
      foreach (valid[i]) if (valid[i]) n++;
      return n;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // TABLE MODEL
  // ---------------------------------------------------------------------------
  // The live and pending versions, and the indices touched by the open batch. An index is free when it
  // is neither live nor pending and the batch has not touched it. Any 256 rules fit, so an add is only
  // ever refused for its index.
  class acl_model;
    rule_list live;
    rule_list pend;
    bit       touched[NumAclRules];

    function new();
      live = new();
      pend = new();
      clear();
    endfunction

    function void clear();
      live.clear();
      pend.clear();
      foreach (touched[i]) touched[i] = 1'b0;
    endfunction

    function bit index_free(input int i);
      return !live.valid[i] && !pend.valid[i] && !touched[i];
    endfunction

    function pna_status_e add_outcome(input int i);
      return index_free(i) ? StatusOk : StatusIndexBusy;
    endfunction

    function pna_status_e del_outcome(input int i);
      return pend.valid[i] ? StatusOk : StatusNotFound;
    endfunction

    function void add(input int i, input rule_t r);
      pend.valid[i] = 1'b1;
      pend.rule[i]  = r;
      touched[i]    = 1'b1;
    endfunction

    function void del(input int i);
      pend.valid[i] = 1'b0;
      touched[i]    = 1'b1;
    endfunction

    function void flip();
      live.copy_from(pend);
    endfunction

    function void reclaimed();
      foreach (touched[i]) touched[i] = 1'b0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  typedef struct {
    key_t         key;
    pna_acl_res_t expected;
    longint       issued;
    bit           ver;
  } lookup_t;

  class acl_env;
    virtual tb_acl_if vif;
    string name;
    acl_model model;

    // Lookups
    lookup_t outstanding[$];
    int inflight[2];
    bit lk_enable;
    int lk_single;  // lookups to issue while lk_enable is low
    int lk_rate;  // percent of the allowed lookup cycles that carry a lookup
    bit lk_gap;
    key_t focus[$];  // when not empty, lookups take their keys from here
    int focus_rate;  // percent of the lookups that take a focus key
    rule_t pool[$];  // rules ever added, to aim keys at

    // Commit and reclaim as the table manager makes them
    bit commit_req;
    bit flip_pending;
    bit reclaim_req;
    bit reclaim_open;
    bit reclaim_seen;

    // Commands
    bit cmd_open;
    bit cmd_taken;
    bit cut_off;  // a reset cut off the last command, so its status means nothing
    bit done_seen;
    pna_status_e done_status;

    // Reset
    int generation;  // counts resets, so that a waiting command knows it was cut off
    int reset_cycles;
    bit init_done;

    // Statistics
    longint n_lookups;
    longint n_match;
    longint n_permit;
    int n_status[256];
    int n_commits;
    longint rule_hits[NumAclRules];
    longint cmd_cycles;  // command taken to its result, summed
    longint cmd_count;
    longint cmd_max;
    longint cmd_last;  // command taken to its result, last command
    longint reclaim_max;

    function new(input virtual tb_acl_if vif, input string name);
      this.vif   = vif;
      this.name  = name;
      this.model = new();
      lk_rate    = 100;
      clear_state();
    endfunction

    function void clear_state();
      outstanding.delete();
      inflight[0] = 0;
      inflight[1] = 0;
      lk_enable   = 1'b0;
      lk_single   = 0;
      lk_gap      = 1'b0;
      focus.delete();
      focus_rate   = 100;
      commit_req   = 1'b0;
      flip_pending = 1'b0;
      reclaim_req  = 1'b0;
      reclaim_open = 1'b0;
      reclaim_seen = 1'b0;
      cmd_open     = 1'b0;
      cmd_taken    = 1'b0;
      done_seen    = 1'b0;
      model.clear();
    endfunction

    function void error(input string msg);
      fail($sformatf("%s cycle %0d: %s", name, vif.cycle, msg));
    endfunction

    function void drive_idle();
      vif.lkup_valid = 1'b0;
      vif.lkup       = '0;
      vif.cmd_valid  = 1'b0;
      vif.cmd        = '0;
      vif.live_ver   = 1'b0;
      vif.commit     = 1'b0;
      vif.reclaim    = 1'b0;
    endfunction

    // KEY CHOICE
    function int pick_in(input int lo, input int hi, input int top);
      int r;
      r = $urandom_range(99);
      if (r < 45) return $urandom_range(hi, lo);
      if (r < 55) return lo;
      if (r < 65) return hi;
      if (r < 75 && lo > 0) return lo - 1;
      if (r < 85 && hi < top) return hi + 1;
      return $urandom_range(top);
    endfunction

    function key_t aim(input rule_t r);
      key_t k;
      int   p;
      k.sa = {$urandom, $urandom};
      k.sa = r.prefix | (k.sa & ~prefix_mask(int'(r.plen)));
      p    = $urandom_range(99);
      // Just outside the prefix: the last prefix bit inverted
      if (p < 12 && r.plen != 0) k.sa[LocFuncW-int'(r.plen)] = !k.sa[LocFuncW-int'(r.plen)];
      k.qid = QidW'(pick_in(int'(r.qid_lo), int'(r.qid_hi), 255));
      k.pid = PidW'(pick_in(int'(r.pid_lo), int'(r.pid_hi), 63));
      return k;
    endfunction

    function key_t pick_key();
      key_t k;
      if (focus.size() != 0 && $urandom_range(99) < focus_rate) begin
        return focus[$urandom_range(focus.size()-1)];
      end
      if (pool.size() != 0 && $urandom_range(99) < 85) begin
        return aim(pool[$urandom_range(pool.size()-1)]);
      end
      k.sa  = {$urandom, $urandom};
      k.qid = QidW'($urandom);
      k.pid = PidW'($urandom);
      return k;
    endfunction

    function void remember(input rule_t r);
      if (pool.size() < PoolSize) pool.push_back(r);
      else pool[$urandom_range(PoolSize-1)] = r;
    endfunction

    // CYCLE STEP
    // Runs on every falling edge: checks what the unit showed in this cycle, then drives the next one.
    function void step();
      if (!vif.rst_n) begin
        reset_cycles++;
        // Flops with an asynchronous reset may wait for the first edge when reset is low from time 0
        if (reset_cycles > 1) begin
          if (vif.res_valid !== 1'b0) error("res_valid_o high in reset");
          if (vif.done_valid !== 1'b0) error("done_valid_o high in reset");
          if (vif.reclaim_done !== 1'b0) error("reclaim_done_o high in reset");
          if (vif.cmd_ready !== 1'b0) error("cmd_ready_o high in reset");
          if (vif.init_busy !== 1'b1) error("init_busy_o low in reset");
        end
        return;
      end
      reset_cycles = 0;
      check_outputs();
      drive_next();
    endfunction

    function void check_outputs();
      lookup_t      e;
      pna_acl_res_t got;

      // Initialization
      if (vif.init_busy === 1'b1 && init_done) error("init_busy_o rose again without a reset");
      if (vif.init_busy === 1'b0) init_done = 1'b1;

      // Lookup results
      if (vif.res_valid === 1'b1) begin
        if (outstanding.size() == 0) error("result with no lookup outstanding");
        e = outstanding.pop_front();
        inflight[e.ver]--;
        got = vif.res;
        if (vif.cycle - e.issued != longint'(Latency)) begin
          error($sformatf(
                "result %0d cycles after its lookup, expected %0d", vif.cycle - e.issued, Latency));
        end
        if (got.match !== e.expected.match || got.permit !== e.expected.permit
            || (e.expected.match && got.rule !== e.expected.rule)) begin
          error($sformatf(
                "lookup sa %h qid %0d pid %0d ver %0d issued at %0d: got match %0d permit %0d rule %0d, expected match %0d permit %0d rule %0d",
                e.key.sa,
                e.key.qid,
                e.key.pid,
                e.ver,
                e.issued,
                got.match,
                got.permit,
                got.rule,
                e.expected.match,
                e.expected.permit,
                e.expected.rule
                ));
        end
        n_lookups++;
        if (got.match) begin
          n_match++;
          rule_hits[got.rule]++;
        end
        if (got.permit) n_permit++;
      end else if (vif.res_valid !== 1'b0) begin
        error("res_valid_o unknown");
      end
      if (outstanding.size() != 0 && vif.cycle - outstanding[0].issued > longint'(Latency)) begin
        error($sformatf("no result for the lookup issued at %0d", outstanding[0].issued));
      end

      // Command results
      if (vif.done_valid === 1'b1) begin
        if (!cmd_open || !(cmd_taken || vif.cmd_fire))
          error("command result with no command taken");
        if (done_seen) error("two results for one command");
        done_seen   = 1'b1;
        done_status = vif.done_status;
      end else if (vif.done_valid !== 1'b0) begin
        error("done_valid_o unknown");
      end

      // Reclaim
      if (vif.reclaim_done === 1'b1) begin
        if (!reclaim_open || reclaim_seen) error("reclaim_done_o with no reclaim outstanding");
        reclaim_seen = 1'b1;
      end else if (vif.reclaim_done !== 1'b0) begin
        error("reclaim_done_o unknown");
      end
    endfunction

    function void drive_next();
      lookup_t e;
      logic [SidW-1:0] da;
      vif.commit     = 1'b0;
      vif.reclaim    = 1'b0;
      vif.lkup_valid = 1'b0;

      // The version flips in the cycle after the commit pulse
      if (flip_pending) begin
        vif.live_ver = !vif.live_ver;
        model.flip();
        flip_pending = 1'b0;
      end
      if (commit_req) begin
        vif.commit   = 1'b1;
        commit_req   = 1'b0;
        flip_pending = 1'b1;
      end
      if (reclaim_req) begin
        vif.reclaim  = 1'b1;
        reclaim_req  = 1'b0;
        reclaim_open = 1'b1;
      end

      // At most one lookup every two cycles
      if (init_done && !lk_gap && ((lk_enable && $urandom_range(
              99
          ) < lk_rate) || lk_single != 0)) begin
        if (!lk_enable) lk_single--;
        e.key      = pick_key();
        e.expected = model.live.lookup(e.key);
        e.issued   = vif.cycle;
        e.ver      = vif.live_ver;
        outstanding.push_back(e);
        inflight[e.ver]++;
        da              = {$urandom, $urandom, $urandom, $urandom};
        da[63:56]       = e.key.qid;
        da[55:50]       = e.key.pid;
        vif.lkup_valid  = 1'b1;
        vif.lkup.da     = da;
        vif.lkup.sa_pfx = e.key.sa;
        vif.lkup.tag    = EpochW'($urandom);
        vif.lkup.ver    = vif.live_ver;
        lk_gap          = 1'b1;
      end else begin
        lk_gap = 1'b0;
      end
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        step();
      end
    endtask

    // RESET
    task reset(input int cycles = 5);
      @(negedge vif.clk);
      assert_reset();
      repeat (cycles) @(negedge vif.clk);
      release_reset();
    endtask

    // Called on a falling edge; the reset is asynchronous
    function void assert_reset();
      vif.rst_n = 1'b0;
      generation++;
      clear_state();
      drive_idle();
      init_done = 1'b0;
    endfunction

    task release_reset();
      longint start;
      vif.rst_n = 1'b1;
      start = vif.cycle;
      while (!init_done) begin
        @(negedge vif.clk);
        if (vif.cycle - start > longint'(InitLimit)) error("initialization did not end");
      end
      $display("INFO %s: initialization took %0d cycles", name, vif.cycle - start);
    endtask

    // COMMANDS
    // Sends one command and returns its status. aborted is set when a reset cut the command off.
    // at_once presents the command in the current cycle when called on a falling edge, instead of
    // in the next one.
    task send(input pna_acl_cmd_t c, output pna_status_e status, output bit aborted,
              input bit at_once = 1'b0);
      int     gen;
      longint start;
      longint taken_at;
      gen     = generation;
      aborted = 1'b0;
      status  = StatusOk;
      cut_off = 1'b0;
      if (!at_once) @(negedge vif.clk);
      if (gen != generation || !init_done) begin
        aborted = 1'b1;
        return;
      end
      cmd_open      = 1'b1;
      cmd_taken     = 1'b0;
      done_seen     = 1'b0;
      vif.cmd       = c;
      vif.cmd_valid = 1'b1;
      start         = vif.cycle;
      do begin
        @(negedge vif.clk);
        if (gen != generation) begin
          aborted = 1'b1;
          return;
        end
        if (vif.cycle - start > longint'(HangLimit)) error("command never taken");
      end while (!vif.cmd_fire);
      cmd_taken     = 1'b1;
      taken_at      = vif.cycle;
      vif.cmd_valid = 1'b0;
      vif.cmd       = noise_cmd();
      while (!done_seen) begin
        @(negedge vif.clk);
        if (gen != generation) begin
          aborted = 1'b1;
          return;
        end
        if (vif.cycle - start > longint'(HangLimit)) error("command never answered");
      end
      status = done_status;
      cmd_count++;
      cmd_last = vif.cycle - taken_at;
      cmd_cycles += cmd_last;
      if (vif.cycle - taken_at > cmd_max) cmd_max = vif.cycle - taken_at;
      cmd_open  = 1'b0;
      cmd_taken = 1'b0;
    endtask

    task add(input int i, input rule_t r, output pna_status_e got, input bit at_once = 1'b0);
      pna_acl_cmd_t c;
      pna_status_e  expected;
      bit           aborted;
      expected = model.add_outcome(i);
      c        = '0;
      c.del    = 1'b0;
      c.rule   = RuleW'(i);
      c.permit = r.permit;
      c.prefix = r.prefix;
      c.plen   = r.plen;
      c.qid_lo = r.qid_lo;
      c.qid_hi = r.qid_hi;
      c.pid_lo = r.pid_lo;
      c.pid_hi = r.pid_hi;
      remember(r);
      send(c, got, aborted, at_once);
      if (aborted) begin
        cut_off = 1'b1;
        return;
      end
      n_status[int'(got)]++;
      if (got != expected) begin
        error($sformatf(
              "acl_add %0d %s with %0d rules pending: status %s, expected %s",
              i,
              rule_text(
                  r
              ),
              model.pend.count(),
              got.name(),
              expected.name()
              ));
      end
      if (got == StatusOk) model.add(i, r);
    endtask

    task del(input int i, output pna_status_e got, input bit at_once = 1'b0);
      pna_acl_cmd_t c;
      pna_status_e  expected;
      bit           aborted;
      expected = model.del_outcome(i);
      // Only the index counts for a delete, so the other fields carry noise
      c        = noise_cmd();
      c.del    = 1'b1;
      c.rule   = RuleW'(i);
      send(c, got, aborted, at_once);
      if (aborted) begin
        cut_off = 1'b1;
        return;
      end
      n_status[int'(got)]++;
      if (got != expected) begin
        error($sformatf("acl_del %0d: status %s, expected %s", i, got.name(), expected.name()));
      end
      if (got == StatusOk) model.del(i);
    endtask

    // Shorthands that insist on a status
    task add_expect(input int i, input rule_t r, input pna_status_e want);
      pna_status_e got;
      add(i, r, got);
      if (cut_off) error($sformatf("acl_add %0d was cut off by a reset", i));
      if (got != want) begin
        error($sformatf(
              "acl_add %0d %s: status %s, the test wanted %s",
              i,
              rule_text(
                  r
              ),
              got.name(),
              want.name()
              ));
      end
    endtask

    task del_expect(input int i, input pna_status_e want);
      pna_status_e got;
      del(i, got);
      if (cut_off) error($sformatf("acl_del %0d was cut off by a reset", i));
      if (got != want) begin
        error($sformatf("acl_del %0d: status %s, the test wanted %s", i, got.name(), want.name()));
      end
    endtask

    // COMMIT
    // Commit pulse, flip, wait until no lookup of the old version is outstanding, then reclaim.
    task commit(output bit aborted);
      int     gen;
      bit     old;
      longint start;
      gen     = generation;
      aborted = 1'b0;
      @(negedge vif.clk);
      if (gen != generation || !init_done) begin
        aborted = 1'b1;
        return;
      end
      old        = vif.live_ver;
      commit_req = 1'b1;
      do begin
        @(negedge vif.clk);
        if (gen != generation) begin
          aborted = 1'b1;
          return;
        end
      end while (commit_req || flip_pending);
      while (inflight[old] != 0) begin
        @(negedge vif.clk);
        if (gen != generation) begin
          aborted = 1'b1;
          return;
        end
      end
      reclaim_seen = 1'b0;
      reclaim_req  = 1'b1;
      start        = vif.cycle;
      while (!reclaim_seen) begin
        @(negedge vif.clk);
        if (gen != generation) begin
          aborted = 1'b1;
          return;
        end
        if (vif.cycle - start > longint'(HangLimit)) error("reclaim never finished");
      end
      reclaim_open = 1'b0;
      if (vif.cycle - start > reclaim_max) reclaim_max = vif.cycle - start;
      model.reclaimed();
      n_commits++;
    endtask

    task commit_batch();
      bit aborted;
      commit(aborted);
    endtask

    task drain();
      lk_enable = 1'b0;
      while (outstanding.size() != 0) @(negedge vif.clk);
    endtask

    task idle(input int cycles);
      repeat (cycles) @(negedge vif.clk);
    endtask

    function void report();
      $display("INFO %s: %0d lookups checked, %0d matched, %0d permitted, %0d commits", name,
               n_lookups, n_match, n_permit, n_commits);
      $display("INFO %s: statuses OK %0d, INDEX_BUSY %0d, NOT_FOUND %0d, TABLE_FULL %0d", name,
               n_status[int'(StatusOk)], n_status[int'(StatusIndexBusy)],
               n_status[int'(StatusNotFound)], n_status[int'(StatusTableFull)]);
      if (cmd_count != 0) begin
        $display(
            "INFO %s: commands took %0d cycles on average and at most %0d, reclaims at most %0d",
            name, cmd_cycles / cmd_count, cmd_max, reclaim_max);
      end
    endfunction
  endclass

endpackage
