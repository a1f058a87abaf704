// Reference model of the slot pool for the accumulator testbench.
package tb_accum_pkg;
  import pna_pkg::*;

  typedef bit [DataW-1:0] line_t;

  // ---------------------------------------------------------------------------
  // LANES
  // ---------------------------------------------------------------------------
  // Lanes are read byte by byte from the stream: byte 0 of a lane is its most significant byte.
  function automatic int lane_bits(pna_type_e typ);
    return (typ == TypeS32 || typ == TypeU32) ? 32 : 16;
  endfunction

  function automatic int lane_count(pna_type_e typ);
    return DataW / lane_bits(typ);
  endfunction

  function automatic bit lane_signed(pna_type_e typ);
    return typ == TypeS32 || typ == TypeS16;
  endfunction

  function automatic longint lane_max(pna_type_e typ);
    return lane_signed(typ) ?
        (longint'(1) <<< (lane_bits(typ) - 1)) - 1 : (longint'(1) <<< lane_bits(typ)) - 1;
  endfunction

  function automatic longint lane_min(pna_type_e typ);
    return lane_signed(typ) ? -(longint'(1) <<< (lane_bits(typ) - 1)) : 0;
  endfunction

  function automatic longint lane_get(line_t data, int lane, pna_type_e typ);
    int     bytes = lane_bits(typ) / 8;
    longint value = 0;
    for (int j = 0; j < bytes; j++) begin
      value = (value <<< 8) | longint'(data[8*(lane*bytes+j)+:8]);
    end
    if (lane_signed(typ) && value >= (longint'(1) <<< (lane_bits(typ) - 1))) begin
      value -= longint'(1) <<< lane_bits(typ);
    end
    return value;
  endfunction

  function automatic line_t lane_put(line_t data, int lane, pna_type_e typ, longint value);
    int bytes = lane_bits(typ) / 8;
    for (int j = 0; j < bytes; j++) begin
      data[8*(lane*bytes+j)+:8] = 8'(value >>> (8 * (bytes - 1 - j)));
    end
    return data;
  endfunction

  function automatic string combo_name(pna_op_e op, pna_type_e typ, bit sat);
    return $sformatf("%s/%s%s", op.name(), typ.name(), sat ? "/sat" : "");
  endfunction

  // ---------------------------------------------------------------------------
  // QUEUE
  // ---------------------------------------------------------------------------
  typedef enum int {
    SlotFree,
    SlotFilling,
    SlotCompleting,  // completing contribution sent, completion not seen yet
    SlotReading,     // complete and stable, read back
    SlotReleasing    // read-back done, waiting for filler reads to drain
  } slot_state_e;

  class queue_model;
    int qid;
    int fanin;
    int slots;
    int lines;
    pna_op_e op;
    pna_type_e typ;
    bit sat;
    int line_base;
    int guard_base;

    slot_state_e state[];
    bit hold[];  // keep a read slot readable
    int count[];
    int hdr_beats[];  // header lines written by the completing contribution
    bit written[][];  // data lines written by the completing contribution
    longint acc[][][];  // exact value per slot, line and lane

    function new(int qid, int fanin, int slots, int lines, pna_op_e op, pna_type_e typ, bit sat,
                 int line_base, int guard_base);
      this.qid = qid;
      this.fanin = fanin;
      this.slots = slots;
      this.lines = lines;
      this.op = op;
      this.typ = typ;
      this.sat = sat;
      this.line_base = line_base;
      this.guard_base = guard_base;
      state = new[slots];
      hold = new[slots];
      count = new[slots];
      hdr_beats = new[slots];
      written = new[slots];
      acc = new[slots];
      for (int s = 0; s < slots; s++) begin
        state[s] = SlotFree;
        hold[s] = 0;
        count[s] = 0;
        written[s] = new[lines];
        acc[s] = new[lines];
        for (int k = 0; k < lines; k++) begin
          acc[s][k] = new[lane_count(typ)];
        end
      end
    endfunction

    function int slot_line(int slot);
      return line_base + slot * (HdrLines + lines);
    endfunction

    function int guard_line(int slot);
      return guard_base + slot * lines;
    endfunction

    function int span();
      return slots * (HdrLines + lines);
    endfunction

    // Exact combine: sums are kept as wide integers, never wrapped or clamped on the way
    function void combine(int slot, int k, line_t data, bit first);
      for (int i = 0; i < lane_count(typ); i++) begin
        longint value = lane_get(data, i, typ);
        longint bits = value & lane_max_bits();
        if (first) begin
          acc[slot][k][i] = (op inside {OpAnd, OpOr, OpXor}) ? bits : value;
        end else begin
          case (op)
            OpSum: acc[slot][k][i] += value;
            OpMin: if (value < acc[slot][k][i]) acc[slot][k][i] = value;
            OpMax: if (value > acc[slot][k][i]) acc[slot][k][i] = value;
            OpAnd: acc[slot][k][i] &= bits;
            OpOr: acc[slot][k][i] |= bits;
            OpXor: acc[slot][k][i] ^= bits;
            default: $fatal(1, "bad op");
          endcase
        end
      end
    endfunction

    function longint lane_max_bits();
      return (longint'(1) <<< lane_bits(typ)) - 1;
    endfunction

    // Result of a lane when the slot completes
    function line_t result(int slot, int k);
      line_t data = '0;
      for (int i = 0; i < lane_count(typ); i++) begin
        longint value = acc[slot][k][i];
        if (op == OpSum && sat) begin
          if (value > lane_max(typ)) value = lane_max(typ);
          if (value < lane_min(typ)) value = lane_min(typ);
        end
        data = lane_put(data, i, typ, value);
      end
      return data;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // EXPECTED OUTPUTS
  // ---------------------------------------------------------------------------
  typedef struct {
    line_t data;
    int    idx;
    bit    last;
    int    qid;
    int    slot;
  } fwd_exp_t;

  typedef struct {
    int qid;
    int slot;
    bit ok;
  } cmpl_exp_t;

  typedef struct {
    int qid;
    bit len_err;
  } done_exp_t;

  // One beat for the driver; gap beats leave acc_valid low
  typedef struct {
    bit            gap;
    pna_acc_beat_t beat;
    bit            probe;  // read back this beat's line while it is in the operate stage
  } drive_t;

endpackage
