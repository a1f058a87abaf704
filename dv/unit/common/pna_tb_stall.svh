// Ready patterns of a stalled stream consumer, shared by the unit testbenches.
typedef enum int {
  StallRandom,     // ready at a fixed rate, the knob of the older tests
  StallLong,       // stalls of 10 to 100 cycles
  StallBubble,     // one-cycle bubbles, never two in a row
  StallAlternate,  // ready in every other cycle, with an odd phase slip
  StallBoundary,   // every first beat of a frame held 1 to 24 cycles
  StallBeat1,      // every second beat of a frame held 1 to 24 cycles
  StallMix         // the five patterns above in turn, a few hundred cycles each
} stall_e;

function automatic stall_e stall_from_name(string name);
  unique case (name)
    "long":      return StallLong;
    "bubble":    return StallBubble;
    "alternate": return StallAlternate;
    "boundary":  return StallBoundary;
    "beat1":     return StallBeat1;
    "mix":       return StallMix;
    default:     return StallRandom;
  endcase
endfunction

// Ready of one consumer, one call per cycle. A held beat is identified by the count of beats
// taken before it, so that a frame of one beat does not hide the next frame's first beat.
class StallGen;
  stall_e pattern;
  stall_e active;
  int     hold;
  bit     ready;
  int     held_beat;
  int     switch_at;

  function new(stall_e pattern);
    this.pattern = pattern;
    active       = (pattern == StallMix) ? StallLong : pattern;
    hold         = 0;
    ready        = 1'b1;
    held_beat    = -1;
    switch_at    = 0;
  endfunction

  // offered: a beat is on offer and not yet taken; pos: its index in its frame (or that of the
  // next beat); taken: beats taken so far
  function bit next(int cycle, bit offered, int pos, int taken);
    int target;
    if (pattern == StallMix && cycle >= switch_at) begin
      active    = stall_e'($urandom_range(int'(StallBeat1), int'(StallLong)));
      switch_at = cycle + $urandom_range(1200, 200);
      hold      = 0;
    end
    if (hold > 0) begin
      hold--;
      ready = 1'b0;
      return ready;
    end
    unique case (active)
      StallLong: begin
        ready = 1'b1;
        if ($urandom_range(99, 0) < 2) begin
          hold  = $urandom_range(99, 9);
          ready = 1'b0;
        end
      end
      StallBubble:    ready = !ready || ($urandom_range(99, 0) >= 30);
      StallAlternate: if ($urandom_range(99, 0) >= 5) ready = !ready;
      StallBoundary, StallBeat1: begin
        target = (active == StallBoundary) ? 0 : 1;
        ready  = 1'b1;
        if (pos == target && held_beat != taken) begin
          ready = 1'b0;
          if (offered) begin
            held_beat = taken;
            hold      = $urandom_range(23, 0);
          end
        end
      end
      default:        ready = 1'b1;
    endcase
    return ready;
  endfunction
endclass
