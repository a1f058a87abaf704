// QUEUE CONFIGURATION
class tb_qcfg;
  int qid = 0;
  int fanin = 2;
  int slots = 4;
  int bytes = 64;
  int op = OpSum;
  int typ = TypeS32;
  bit sat = 0;
  int epoch = 1;
  int dest = DestSink;
  int cbatch = 1;
  int up_credits = 0;
  int line_base = -1;
  int ctx_base = -1;
  int guard_base = -1;
  int ret_base = -1;
  int local_gid = 0;
  bit [127:0] up_prefix = '0;
  int up_plen = 0;

  function int lines();
    return bytes / 64;
  endfunction

  function int slot_lines();
    return 3 + bytes / 64;
  endfunction

  function bit signed_sat();
    return sat && (typ == TypeS32 || typ == TypeS16);
  endfunction

  function tb_qcfg copy();
    tb_qcfg c = new;
    c.qid = qid;
    c.fanin = fanin;
    c.slots = slots;
    c.bytes = bytes;
    c.op = op;
    c.typ = typ;
    c.sat = sat;
    c.epoch = epoch;
    c.dest = dest;
    c.cbatch = cbatch;
    c.up_credits = up_credits;
    c.line_base = line_base;
    c.ctx_base = ctx_base;
    c.guard_base = guard_base;
    c.ret_base = ret_base;
    c.local_gid = local_gid;
    c.up_prefix = up_prefix;
    c.up_plen = up_plen;
    return c;
  endfunction
endclass

function automatic string op_name(int op);
  case (op)
    OpSum: return "SUM";
    OpMin: return "MIN";
    OpMax: return "MAX";
    OpAnd: return "AND";
    OpOr: return "OR";
    OpXor: return "XOR";
    default: return $sformatf("OP%0d", op);
  endcase
endfunction

function automatic string type_name(int typ, bit sat);
  string s;
  case (typ)
    TypeS32: s = "S32";
    TypeU32: s = "U32";
    TypeS16: s = "S16";
    default: s = "U16";
  endcase
  return sat ? {s, "_SAT"} : s;
endfunction

function automatic string cnt_name(int id);
  pna_cnt_e e = pna_cnt_e'(id);
  string s = e.name();
  if (s.len() > 3) return s.substr(3, s.len() - 1);
  return $sformatf("C%0d", id);
endfunction

// counters kept per queue (contract A12)
function automatic bit cnt_per_queue(int id);
  case (id)
    CntLocalAgg, CntContribOk, CntAggSent, CntCreditSent, CntCreditIn, CntErrAclDeny,
    CntErrInactive, CntErrStale, CntErrLength, CntErrSeq, CntErrNoCredit, CntAggDropped:
    return 1;
    default: return 0;
  endcase
endfunction

typedef int tb_layout_t[4];

// COMMAND DESCRIPTOR
class tb_cmd;
  string text;
  int opcode;
  int tag;
  int unsigned words[$];
  string error = "";  // text form that could not be parsed

  // overrides for malformed descriptors
  int len_override = -1;
  int opcode_override = -1;

  // sid_add, sid_del
  bit [127:0] prefix;
  int plen;
  int behav = BehavLocator;
  tb_layout_t layout;
  bit layout_given = 0;

  // acl_add, acl_del
  int rule = 0;
  bit permit = 1;
  int qid_lo = 0;
  int qid_hi = 255;
  int pid_lo = 0;
  int pid_hi = 63;

  // queue commands
  tb_qcfg cfg;
  bit dest_given = 0;

  // group_set
  int gid = 0;
  int child_base = -1;
  bit [127:0] children[$];
  int count_override = -1;

  // stat_read
  int stat_id = 0;
  bit stat_global = 0;

  // expected result, filled in by the model
  int exp_status = StatusOk;
  int alt_status = -1;
  bit check_data = 0;
  longint unsigned exp_data = 0;
  bit [63:0] got_data;
  int got_status;

  function new();
    cfg = new;
  endfunction

  static function int num(string v);
    if (v.len() > 2 && v.substr(0, 1) == "0x") return v.substr(2, v.len() - 1).atohex();
    return v.atoi();
  endfunction

  static function int behav_of(string v);
    case (v)
      "REDUCE": return BehavReduce;
      "REPLICATE": return BehavReplicate;
      "CREDIT": return BehavCredit;
      "LOCATOR": return BehavLocator;
      default: return -1;
    endcase
  endfunction

  static function int op_of(string v);
    case (v)
      "SUM": return OpSum;
      "MIN": return OpMin;
      "MAX": return OpMax;
      "AND": return OpAnd;
      "OR": return OpOr;
      "XOR": return OpXor;
      default: return (v.len() > 0 && v.getc(0) >= "0" && v.getc(0) <= "9") ? num(v) : -1;
    endcase
  endfunction

  static function int cnt_of(string v);
    for (int id = 0; id < NumCnt; id++) if (cnt_name(id) == v) return id;
    return (v.len() > 0 && v.getc(0) >= "0" && v.getc(0) <= "9") ? num(v) : -1;
  endfunction

  // "lo-hi" or "n"
  static function void span_of(string v, output int lo, output int hi);
    int dash = -1;
    for (int k = 0; k < v.len(); k++) if (v.getc(k) == "-") dash = k;
    if (dash < 0) begin
      lo = num(v);
      hi = lo;
    end else begin
      lo = num(v.substr(0, dash - 1));
      hi = num(v.substr(dash + 1, v.len() - 1));
    end
  endfunction

  function void parse_layout(string v);
    int field = 0;
    int start = 0;
    layout = '{0, 0, 0, 0};
    layout_given = 1;
    if (v == "none") return;
    for (int k = 0; k <= v.len(); k++) begin
      if (k == v.len() || v.getc(k) == ",") begin
        string item = v.substr(start, k - 1);
        int colon = -1;
        for (int j = 0; j < item.len(); j++) if (item.getc(j) == ":") colon = j;
        if (field < 4)
          layout[field] = (colon >= 0) ? item.substr(
              colon + 1, item.len() - 1
          ).atoi() : item.atoi();
        field++;
        start = k + 1;
      end
    end
  endfunction

  // Text form of the requirement, for example
  // "queue_open qid=17 fanin=8 slots=128 bytes=512 op=SUM type=S32_SAT epoch=1 up=fc00:a:9:4::/64"
  function void parse(string line);
    string tokens[$];
    int start = 0;
    text = line;
    for (int k = 0; k <= line.len(); k++) begin
      if (k == line.len() || line.getc(k) == " ") begin
        if (k > start) tokens.push_back(line.substr(start, k - 1));
        start = k + 1;
      end
    end
    if (tokens.size() == 0) begin
      error = "empty command";
      return;
    end
    case (tokens[0])
      "sid_add": opcode = OpcSidAdd;
      "sid_del": opcode = OpcSidDel;
      "acl_add": opcode = OpcAclAdd;
      "acl_del": opcode = OpcAclDel;
      "queue_open": opcode = OpcQueueOpen;
      "queue_close": opcode = OpcQueueClose;
      "queue_replay": opcode = OpcQueueReplay;
      "group_set": opcode = OpcGroupSet;
      "commit": opcode = OpcCommit;
      "stat_read": opcode = OpcStatRead;
      default: begin
        error = {"unknown command ", tokens[0]};
        return;
      end
    endcase
    for (int t = 1; t < tokens.size(); t++) begin
      string tok = tokens[t];
      string key = tok;
      string val = "";
      int eq = -1;
      for (int k = 0; k < tok.len(); k++) if (tok.getc(k) == "=" && eq < 0) eq = k;
      if (eq >= 0) begin
        key = tok.substr(0, eq - 1);
        val = tok.substr(eq + 1, tok.len() - 1);
      end
      if (eq < 0 && (opcode == OpcSidAdd || opcode == OpcSidDel) && t == 1) begin
        prefix = ip6_parse(tok, plen);
        if (plen < 0) error = {"bad prefix ", tok};
        continue;
      end
      case (key)
        "behav": behav = behav_of(val);
        "arg": parse_layout(val);
        "len": len_override = num(val);
        "opcode": opcode_override = num(val);
        "prio", "rule": rule = num(val);
        "permit": permit = 1;
        "deny": permit = 0;
        "src": begin
          prefix = ip6_parse(val, plen);
          if (plen < 0) error = {"bad prefix ", val};
          if (plen == 128) plen = 64;
        end
        "qid": begin
          span_of(val, qid_lo, qid_hi);
          cfg.qid = qid_lo;
        end
        "pid": span_of(val, pid_lo, pid_hi);
        "fanin": cfg.fanin = num(val);
        "slots": cfg.slots = num(val);
        "bytes": cfg.bytes = num(val);
        "op": cfg.op = op_of(val);
        "type": begin
          string base = val;
          cfg.sat = 0;
          if (val.len() > 4 && val.substr(val.len() - 4, val.len() - 1) == "_SAT") begin
            cfg.sat = 1;
            base = val.substr(0, val.len() - 5);
          end
          case (base)
            "S32":   cfg.typ = TypeS32;
            "U32":   cfg.typ = TypeU32;
            "S16":   cfg.typ = TypeS16;
            "U16":   cfg.typ = TypeU16;
            default: error = {"bad type ", val};
          endcase
        end
        "sat": cfg.sat = num(val) != 0;
        "epoch": cfg.epoch = num(val);
        "up": begin
          cfg.up_prefix = ip6_parse(val, cfg.up_plen);
          if (cfg.up_plen < 0) error = {"bad prefix ", val};
          cfg.dest   = DestUp;
          dest_given = 1;
        end
        "up_plen": cfg.up_plen = num(val);
        "local_gid": begin
          cfg.local_gid = num(val);
          cfg.dest = DestLocal;
          dest_given = 1;
        end
        "dest": begin
          cfg.dest = (val == "up") ? DestUp : (val == "local") ? DestLocal : (val == "sink") ? DestSink
                   : num(val);
          dest_given = 1;
        end
        "up_credits": cfg.up_credits = num(val);
        "credit_batch": cfg.cbatch = num(val);
        "line_base": cfg.line_base = num(val);
        "ctx_base": cfg.ctx_base = num(val);
        "guard_base": cfg.guard_base = num(val);
        "ret_base": cfg.ret_base = num(val);
        "gid": gid = num(val);
        "base": child_base = num(val);
        "count": count_override = num(val);
        "child": begin
          int child_len;
          children.push_back(ip6_parse(val, child_len));
          if (child_len < 0) error = {"bad child ", val};
        end
        "id": stat_id = cnt_of(val);
        "global": stat_global = num(val) != 0;
        default: error = {"unknown keyword ", key};
      endcase
    end
    if (opcode == OpcSidAdd && !layout_given) begin
      case (behav)
        BehavReduce: layout = '{8, 6, 16, 0};
        BehavReplicate, BehavCredit: layout = '{8, 0, 0, 0};
        default: layout = '{0, 0, 0, 0};
      endcase
    end
  endfunction

  // Binary layout of contract A9; defaults must be filled in before this.
  function void encode();
    int unsigned body[$];
    int length;
    int count;
    words.delete();
    case (opcode)
      OpcSidAdd: begin
        body.push_back(prefix[127:96]);
        body.push_back(prefix[95:64]);
        body.push_back((plen & 32'h7f) | ((behav & 3) << 8));
        body.push_back(
            (layout[0] & 8'hff) | ((layout[1] & 8'hff) << 8) |
                       ((layout[2] & 8'hff) << 16) | ((layout[3] & 8'hff) << 24));
      end
      OpcSidDel: begin
        body.push_back(prefix[127:96]);
        body.push_back(prefix[95:64]);
        body.push_back(plen & 32'h7f);
      end
      OpcAclAdd: begin
        body.push_back((rule & 8'hff) | (32'(permit) << 8) | ((plen & 32'h7f) << 16));
        body.push_back(prefix[127:96]);
        body.push_back(prefix[95:64]);
        body.push_back(
            (qid_lo & 8'hff) | ((qid_hi & 8'hff) << 8) | ((pid_lo & 8'hff) << 16) |
                       ((pid_hi & 8'hff) << 24));
      end
      OpcAclDel: body.push_back(rule & 8'hff);
      OpcQueueOpen: begin
        body.push_back(
            (cfg.qid & 8'hff) | ((cfg.fanin & 8'h7f) << 8) | ((cfg.slots & 16'h1ff) << 16));
        body.push_back(
            ((cfg.bytes / 64) & 8'h3f) | ((cfg.op & 7) << 8) | ((cfg.typ & 3) << 12) |
                       (32'(cfg.sat) << 14) | ((cfg.epoch & 16'hffff) << 16));
        body.push_back(
            (cfg.dest & 3) | ((cfg.cbatch & 8'hff) << 8) | ((cfg.up_credits & 16'hffff) << 16));
        body.push_back((cfg.line_base & 12'hfff) | ((cfg.ctx_base & 12'hfff) << 16));
        body.push_back((cfg.guard_base & 10'h3ff) | ((cfg.ret_base & 11'h7ff) << 16));
        body.push_back(cfg.local_gid & 8'hff);
        body.push_back(cfg.up_prefix[127:96]);
        body.push_back(cfg.up_prefix[95:64]);
        body.push_back(cfg.up_plen & 32'h7f);
      end
      OpcQueueClose: body.push_back(cfg.qid & 8'hff);
      OpcQueueReplay: body.push_back((cfg.qid & 8'hff) | ((cfg.epoch & 16'hffff) << 16));
      OpcGroupSet: begin
        count = (count_override >= 0) ? count_override : children.size();
        body.push_back((gid & 8'hff) | ((count & 8'h7f) << 8) | ((child_base & 11'h7ff) << 16));
        foreach (children[i]) begin
          body.push_back(children[i][127:96]);
          body.push_back(children[i][95:64]);
          body.push_back(children[i][63:32]);
          body.push_back(children[i][31:0]);
        end
      end
      OpcStatRead:
      body.push_back((cfg.qid & 8'hff) | ((stat_id & 5'h1f) << 8) | (32'(stat_global) << 16));
      default: ;
    endcase
    length = body.size() + 1;
    if (len_override >= 0) begin
      length = len_override;
      while (body.size() > length - 1 && body.size() > 0) void'(body.pop_back());
      while (body.size() < length - 1) body.push_back(0);
    end
    words.push_back(
        (((opcode_override >= 0) ? opcode_override : opcode) << 28) |
                    ((length & 12'hfff) << 16) | (tag & 16'hffff));
    foreach (body[i]) words.push_back(body[i]);
  endfunction
endclass
