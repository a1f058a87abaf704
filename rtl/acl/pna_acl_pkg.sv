// Types of the producer ACL.
package pna_acl_pkg;

  import pna_pkg::*;

  localparam int unsigned AclLatency = 15;  // lookup issue to result
  localparam int unsigned MatchStages = 3;  // AND, group encode, group select

  // Source chunks of SA bits 127:64, six bits each from the top, the last one shorter
  localparam int unsigned ChunkW = 6;
  localparam int unsigned NumChunks = (LocFuncW + ChunkW - 1) / ChunkW;
  localparam int unsigned LastChunkW = LocFuncW - (NumChunks - 1) * ChunkW;
  localparam int unsigned ChunkRows = 1 << ChunkW;

  localparam int unsigned NumQidRows = 1 << QidW;
  localparam int unsigned NumPidRows = 1 << PidW;

  // The chunk tables and the pid table share one depth and are walked in groups, so that the
  // qid table sets the length of a rewrite
  localparam int unsigned NumShort = NumChunks + 1;  // chunk tables, then the pid table
  localparam int unsigned ShortPid = NumChunks;  // index of the pid table among them
  localparam int unsigned NumTables = NumShort + 1;
  localparam int unsigned ShortGroups = NumQidRows / ChunkRows;
  localparam int unsigned GroupTables = (NumShort + ShortGroups - 1) / ShortGroups;
  localparam int unsigned ShortRowW = $clog2(ChunkRows);
  localparam int unsigned GroupW = $clog2(ShortGroups);

  // Chunk k of a source key; the last one takes the low rows of its table
  function automatic logic [ChunkW-1:0] src_chunk(input logic [LocFuncW-1:0] key,
                                                  input int unsigned k);
    if (k < NumChunks - 1) begin
      return key[LocFuncW-1-k*ChunkW-:ChunkW];
    end
    return ChunkW'(key[LastChunkW-1:0]);
  endfunction

  typedef enum logic [2:0] {
    StInit,
    StIdle,
    StAddCheck,
    StRowRead,
    StRowWrite,
    StRowHold,
    StDelCheck,
    StDone
  } acl_state_e;

endpackage
