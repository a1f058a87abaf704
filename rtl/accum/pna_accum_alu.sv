// Two-stage lane ALU: operate, then saturate or select.
module pna_accum_alu
  import pna_pkg::*;
#(
    localparam int unsigned CarryBits = HalfLanes * CarryW
) (
    input logic clk_i,
    input logic rst_ni,

    // Operate stage
    input logic                      valid_i,
    input pna_op_e                   op_i,
    input pna_type_e                 typ_i,
    input logic                      sat_i,
    input logic                      pass_i,   // write the beat as it is: header or first arrival
    input logic                      final_i,  // completing contribution: apply the final clamp
    input logic      [    DataW-1:0] pool_i,
    input logic      [    DataW-1:0] beat_i,
    input logic      [CarryBits-1:0] carry_i,

    // Saturate or select stage, one cycle later
    output logic [    DataW-1:0] result_o,
    output logic [CarryBits-1:0] carry_o
);

  `include "pna_assert.svh"

  localparam int unsigned HalfW = 16;
  localparam logic [CarryW-1:0] CarryOne = CarryW'(1);

  // Native word of lane position w: byte 4w is the most significant byte
  function automatic logic [LaneW-1:0] word_of(logic [DataW-1:0] data, int unsigned w);
    return {data[32*w+:8], data[32*w+8+:8], data[32*w+16+:8], data[32*w+24+:8]};
  endfunction

  function automatic logic [LaneW-1:0] bytes_of(logic [LaneW-1:0] word);
    return {word[7:0], word[15:8], word[23:16], word[31:24]};
  endfunction

  // MODE
  logic wide;
  logic signed_hi;
  logic signed_lo;

  assign wide = (typ_i == TypeS32) || (typ_i == TypeU32);
  assign signed_hi = (typ_i == TypeS32) || (typ_i == TypeS16);
  assign signed_lo = (typ_i == TypeS16);

  pna_op_e   op_q;
  pna_type_e typ_q;
  logic      sat_q;
  logic      pass_q;
  logic      final_q;
  logic      wide_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      op_q    <= op_i;
      typ_q   <= typ_i;
      sat_q   <= sat_i;
      pass_q  <= pass_i;
      final_q <= final_i;
      wide_q  <= wide;
    end
  end

  logic signed_sat_q;
  logic unsigned_sat_q;

  assign signed_sat_q   = (op_q == OpSum) && sat_q && ((typ_q == TypeS32) || (typ_q == TypeS16));
  assign unsigned_sat_q = (op_q == OpSum) && sat_q && ((typ_q == TypeU32) || (typ_q == TypeU16));

  for (genvar w = 0; w < Lanes; w++) begin : g_word
    // OPERATE
    logic        [LaneW-1:0] pool_word;
    logic        [LaneW-1:0] beat_word;
    logic        [  HalfW:0] sum_lo;
    logic        [  HalfW:0] sum_hi;
    logic signed [  HalfW:0] pool_lo;  // halves extended by their sign when the type is signed
    logic signed [  HalfW:0] beat_lo;
    logic signed [  HalfW:0] pool_hi;
    logic signed [  HalfW:0] beat_hi;
    logic                    less_lo;
    logic                    less_hi;
    logic                    equal_hi;
    logic        [LaneW-1:0] value;

    assign pool_word = word_of(pool_i, w);
    assign beat_word = word_of(beat_i, w);

    // One 32-bit adder with its carry broken at bit 16 for the packed types
    assign sum_lo = {1'b0, pool_word[15:0]} + {1'b0, beat_word[15:0]};
    assign sum_hi = {1'b0, pool_word[31:16]} + {1'b0, beat_word[31:16]}
        + 17'(wide && sum_lo[HalfW]);

    assign pool_lo = {signed_lo && pool_word[15], pool_word[15:0]};
    assign beat_lo = {signed_lo && beat_word[15], beat_word[15:0]};
    assign pool_hi = {signed_hi && pool_word[31], pool_word[31:16]};
    assign beat_hi = {signed_hi && beat_word[31], beat_word[31:16]};
    assign less_lo = pool_lo < beat_lo;
    assign less_hi = pool_hi < beat_hi;
    assign equal_hi = (pool_word[31:16] == beat_word[31:16]);

    always_comb begin
      unique case (op_i)
        OpSum:   value = {sum_hi[HalfW-1:0], sum_lo[HalfW-1:0]};
        OpAnd:   value = pool_word & beat_word;
        OpOr:    value = pool_word | beat_word;
        OpXor:   value = pool_word ^ beat_word;
        default: value = pool_word;
      endcase
      if (pass_i) begin
        value = beat_word;
      end
    end

    logic [ LaneW-1:0] value_q;
    logic [ LaneW-1:0] beat_q;
    logic              less_lo_q;
    logic              less_hi_q;
    logic              equal_hi_q;
    logic              carry_lo_q;
    logic              carry_hi_q;
    logic              pool_sign_lo_q;
    logic              pool_sign_hi_q;
    logic              beat_sign_lo_q;
    logic              beat_sign_hi_q;
    logic [CarryW-1:0] count_lo_q;
    logic [CarryW-1:0] count_hi_q;

    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        value_q        <= value;
        beat_q         <= beat_word;
        less_lo_q      <= less_lo;
        less_hi_q      <= less_hi;
        equal_hi_q     <= equal_hi;
        carry_lo_q     <= sum_lo[HalfW];
        carry_hi_q     <= sum_hi[HalfW];
        pool_sign_lo_q <= pool_word[15];
        pool_sign_hi_q <= pool_word[31];
        beat_sign_lo_q <= beat_word[15];
        beat_sign_hi_q <= beat_word[31];
        count_hi_q     <= carry_i[CarryW*(2*w)+:CarryW];
        count_lo_q     <= carry_i[CarryW*(2*w+1)+:CarryW];
      end
    end

    // SELECT
    logic             pool_less_hi;
    logic             pool_less_lo;
    logic             take_pool_hi;
    logic             take_pool_lo;
    logic [LaneW-1:0] select_word;

    assign pool_less_hi = wide_q ? (less_hi_q || (equal_hi_q && less_lo_q)) : less_hi_q;
    assign pool_less_lo = wide_q ? pool_less_hi : less_lo_q;
    assign take_pool_hi = (op_q == OpMin) ? pool_less_hi : !pool_less_hi;
    assign take_pool_lo = (op_q == OpMin) ? pool_less_lo : !pool_less_lo;
    assign select_word = {
      take_pool_hi ? value_q[31:16] : beat_q[31:16], take_pool_lo ? value_q[15:0] : beat_q[15:0]
    };

    // UNSIGNED SATURATION
    logic [LaneW-1:0] usat_word;

    assign usat_word = {
      carry_hi_q ? 16'hffff : value_q[31:16],
      (wide_q ? carry_hi_q : carry_lo_q) ? 16'hffff : value_q[15:0]
    };

    // SIGNED CARRY COUNTS
    // The pool keeps the wrapped sum and the guard keeps how many times it wrapped, so the exact
    // sum is wrapped + count * 2^width and the clamp at completion is order-free.
    logic              up_hi;
    logic              down_hi;
    logic              up_lo;
    logic              down_lo;
    logic [CarryW-1:0] count_hi;
    logic [CarryW-1:0] count_lo;

    assign up_hi   = !pool_sign_hi_q && !beat_sign_hi_q && value_q[31];
    assign down_hi = pool_sign_hi_q && beat_sign_hi_q && !value_q[31];
    assign up_lo   = !pool_sign_lo_q && !beat_sign_lo_q && value_q[15];
    assign down_lo = pool_sign_lo_q && beat_sign_lo_q && !value_q[15];

    always_comb begin
      count_hi = count_hi_q;
      if (up_hi) begin
        count_hi = count_hi_q + CarryOne;
      end else if (down_hi) begin
        count_hi = count_hi_q - CarryOne;
      end
      count_lo = count_lo_q;
      if (up_lo) begin
        count_lo = count_lo_q + CarryOne;
      end else if (down_lo) begin
        count_lo = count_lo_q - CarryOne;
      end
    end

    // Final clamp: a positive count means the exact sum is above the range, a negative one below it
    logic [LaneW-1:0] ssat_word;

    always_comb begin
      ssat_word = value_q;
      if (final_q) begin
        if (wide_q) begin
          if (count_hi[CarryW-1]) begin
            ssat_word = 32'h8000_0000;
          end else if (count_hi != '0) begin
            ssat_word = 32'h7fff_ffff;
          end
        end else begin
          if (count_hi[CarryW-1]) begin
            ssat_word[31:16] = 16'h8000;
          end else if (count_hi != '0) begin
            ssat_word[31:16] = 16'h7fff;
          end
          if (count_lo[CarryW-1]) begin
            ssat_word[15:0] = 16'h8000;
          end else if (count_lo != '0) begin
            ssat_word[15:0] = 16'h7fff;
          end
        end
      end
    end

    // RESULT
    logic [LaneW-1:0] result_word;

    always_comb begin
      result_word = value_q;
      if (!pass_q) begin
        if ((op_q == OpMin) || (op_q == OpMax)) begin
          result_word = select_word;
        end else if (signed_sat_q) begin
          result_word = ssat_word;
        end else if (unsigned_sat_q) begin
          result_word = usat_word;
        end
      end
    end

    assign result_o[32*w+:32] = bytes_of(result_word);
    assign carry_o[CarryW*(2*w)+:CarryW] = (pass_q || !signed_sat_q) ? '0 : count_hi;
    assign carry_o[CarryW*(2*w+1)+:CarryW] = (pass_q || !signed_sat_q || wide_q) ? '0 : count_lo;
  end

  // ASSERTIONS
  `PNA_ASSERT(op_legal, valid_i |-> op_i inside {OpSum, OpMin, OpMax, OpAnd, OpOr, OpXor})
  `PNA_ASSERT(sat_with_sum, valid_i && sat_i && !pass_i |-> op_i == OpSum)
  `PNA_ASSERT_KNOWN(valid_known, valid_i)

endmodule
