// Types of the producer ACL.
package pna_acl_pkg;

  import pna_pkg::*;

  localparam int unsigned NumQidRows = 1 << QidW;  // qid table rows
  localparam int unsigned NumPidRows = 1 << PidW;  // pid table rows
  localparam int unsigned VecIdxW = $clog2(NumAclVectors);  // source vector index, widest build
  localparam int unsigned RefW = RuleW + 1;  // rules sharing one source prefix, 0 to 256

  // Source trie geometry: three cycles shorter than the SID trie, so that the vector read and the
  // two encoder stages fit behind it
  localparam int unsigned SrcRootBits = 10;
  localparam int unsigned SrcStride = 6;
  localparam int unsigned SrcLevels = 9;
  localparam int unsigned SrcTrieLatency = SrcLevels + 4;

  // One distinct source prefix and the rules that use it
  typedef struct packed {
    logic alloc;  // entry holds a prefix of the live or the pending version
    logic born;  // allocated since the last reclaim, unknown to the live version
    logic [RefW-1:0] refs;  // pending rules with this source; 0 once deleted from the pending trie
    logic [PlenW-1:0] len;
    logic [LocFuncW-1:0] prefix;  // zero past len
  } acl_entry_t;

  typedef struct packed {
    logic               dirty;  // deleted since the last reclaim, bits not cleared yet
    logic [VecIdxW-1:0] entry;  // source vector of the rule
  } acl_rule_t;

  typedef enum logic [4:0] {
    StInit,
    StIdle,
    StAddRd,
    StAddChk,
    StWalkRd,
    StWalkEval,
    StVecRd,
    StVecCap,
    StVecWr,
    StDecide,
    StTrieReq,
    StTrieWait,
    StNewVec,
    StEntWr,
    StRangeRd,
    StRangeCap,
    StRangeWr,
    StRuleWr,
    StDelRd,
    StDelEnt,
    StDelChk,
    StDelWr,
    StRcRd,
    StRcCap,
    StRcWr,
    StRcEnd,
    StDone
  } acl_state_e;

endpackage
