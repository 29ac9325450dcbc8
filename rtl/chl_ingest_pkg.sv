// Ingest window constants and index arithmetic

package chl_ingest_pkg;
  import chl_pkg::*;

  localparam int TAG_LSB = SLOT_W;
  localparam int TAG_MSB = 16;
  localparam int TAG_BITS = TAG_MSB - TAG_LSB + 1;
  localparam int FIELD_W = 16;
  localparam logic [INDEX_W-1:0] WINDOW_SPAN = INDEX_W'(REORDER_DEPTH);
  localparam int INDEX_SEGMENTS = 8;
  localparam int SEGMENT_W = INDEX_W / INDEX_SEGMENTS;
  localparam logic [SEGMENT_W-1:0] SEGMENT_ONES = '1;

  typedef enum logic [1:0] {
    CLASS_START,
    CLASS_WINDOW,
    CLASS_STALE,
    CLASS_RESTART
  } class_e;

  // The head and the newest index each have a copy that is one ahead, which they take when
  // they step, so no carry chain follows the release or pacing decision. The copies step in
  // segments of 8 bits. A registered flag per segment marks it all ones, so the carry into
  // each segment is ready at the clock edge and no 64-bit carry chain is built.
  function automatic logic [INDEX_SEGMENTS-1:0] segments_full(input logic [INDEX_W-1:0] value);
    logic [INDEX_SEGMENTS-1:0] full;
    for (int s = 0; s < INDEX_SEGMENTS; s++) begin
      full[s] = value[s*SEGMENT_W+:SEGMENT_W] == SEGMENT_ONES;
    end
    return full;
  endfunction

  function automatic logic [INDEX_W-1:0] index_step(input logic [INDEX_W-1:0] value,
                                                    input logic [INDEX_SEGMENTS-1:0] full);
    logic [INDEX_W-1:0] result;
    logic carry;
    carry = 1'b1;
    for (int s = 0; s < INDEX_SEGMENTS; s++) begin
      result[s*SEGMENT_W+:SEGMENT_W] = value[s*SEGMENT_W+:SEGMENT_W] + SEGMENT_W'(carry);
      carry = carry && full[s];
    end
    return result;
  endfunction

  function automatic logic [INDEX_SEGMENTS-1:0] segments_full_step(
      input logic [INDEX_W-1:0] value, input logic [INDEX_SEGMENTS-1:0] full);
    logic [INDEX_SEGMENTS-1:0] result;
    logic carry;
    carry = 1'b1;
    for (int s = 0; s < INDEX_SEGMENTS; s++) begin
      result[s] = carry ? value[s*SEGMENT_W+:SEGMENT_W] == SEGMENT_ONES - 1'b1 : full[s];
      carry = carry && full[s];
    end
    return result;
  endfunction

  function automatic logic [INDEX_W-1:0] index_plus_one(input logic [INDEX_W-1:0] value);
    return index_step(value, segments_full(value));
  endfunction

  function automatic logic [INDEX_SEGMENTS-1:0] plus_one_full(input logic [INDEX_W-1:0] value);
    return segments_full_step(value, segments_full(value));
  endfunction

  // Subtract in segments of 8 bits that form the difference both with and without a
  // borrow in, so the borrow crosses each segment through one multiplexer. The top bit of
  // the result is the borrow out.
  function automatic logic [INDEX_W:0] index_difference(input logic [INDEX_W-1:0] minuend,
                                                        input logic [INDEX_W-1:0] subtrahend);
    logic [INDEX_W-1:0] result;
    logic [SEGMENT_W:0] plain;
    logic [SEGMENT_W:0] borrowed;
    logic borrow;
    borrow = 1'b0;
    for (int s = 0; s < INDEX_SEGMENTS; s++) begin
      plain = {1'b0, minuend[s*SEGMENT_W+:SEGMENT_W]} - {1'b0, subtrahend[s*SEGMENT_W+:SEGMENT_W]};
      borrowed = {1'b0, minuend[s*SEGMENT_W+:SEGMENT_W]} -
          {1'b0, subtrahend[s*SEGMENT_W+:SEGMENT_W]} - (SEGMENT_W + 1)'(1);
      result[s*SEGMENT_W+:SEGMENT_W] = borrow ? borrowed[SEGMENT_W-1:0] : plain[SEGMENT_W-1:0];
      borrow = borrow ? borrowed[SEGMENT_W] : plain[SEGMENT_W];
    end
    return {borrow, result};
  endfunction

endpackage
