// Two-stage multiplier

module chl_bxs_mul #(
    parameter  int A_W = 16,
    parameter  int B_W = 16,
    localparam int P_W = A_W + B_W
) (
    input logic clk,
    input logic enable,
    input logic [A_W-1:0] a,
    input logic [B_W-1:0] b,
    output logic [P_W-1:0] product
);

  // The first stage reduces the partial products to a sum and a carry word, and the second
  // adds those two in segments. Neither stage holds a carry chain longer than one segment.
  localparam int REDUCE_LEVELS = 10;
  localparam int SEGMENT_W = 13;
  localparam int SEGMENTS = (P_W + SEGMENT_W - 1) / SEGMENT_W;
  localparam int PADDED_W = SEGMENTS * SEGMENT_W;

  logic [P_W-1:0] sum_word;
  logic [P_W-1:0] carry_word;

  // Reduce the partial products three to two until two are left
  always_ff @(posedge clk) begin
    logic [P_W-1:0] rows[B_W];
    logic [P_W-1:0] first;
    logic [P_W-1:0] second;
    logic [P_W-1:0] third;
    int count;
    int next;
    for (int row = 0; row < B_W; row++) rows[row] = b[row] ? P_W'(a) << row : '0;
    count = B_W;
    for (int level = 0; level < REDUCE_LEVELS; level++) begin
      if (count > 2) begin
        next = 0;
        for (int row = 0; row < B_W; row++) begin
          if (row % 3 == 0 && row + 2 < count) begin
            first = rows[row];
            second = rows[row+1];
            third = rows[row+2];
            rows[next] = first ^ second ^ third;
            rows[next+1] = ((first & second) | (first & third) | (second & third)) << 1;
            next = next + 2;
          end else if (row >= count - count % 3 && row < count) begin
            rows[next] = rows[row];
            next = next + 1;
          end
        end
        count = next;
      end
    end
    if (enable) begin
      sum_word   <= rows[0];
      carry_word <= count > 1 ? rows[1] : '0;
    end
  end

  // Add the two words, each segment with and without a carry in
  always_ff @(posedge clk) begin
    logic [PADDED_W-1:0] left;
    logic [PADDED_W-1:0] right;
    /* verilator lint_off UNUSEDSIGNAL */
    // The padding above the top segment is not returned
    logic [PADDED_W-1:0] result;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [SEGMENT_W:0] plain;
    logic [SEGMENT_W:0] carried;
    logic carry;
    left  = PADDED_W'(sum_word);
    right = PADDED_W'(carry_word);
    carry = 1'b0;
    for (int segment = 0; segment < SEGMENTS; segment++) begin
      plain = {1'b0, left[segment*SEGMENT_W+:SEGMENT_W]} +
          {1'b0, right[segment*SEGMENT_W+:SEGMENT_W]};
      carried = {1'b0, left[segment*SEGMENT_W+:SEGMENT_W]} +
          {1'b0, right[segment*SEGMENT_W+:SEGMENT_W]} + (SEGMENT_W + 1)'(1);
      result[segment*SEGMENT_W+:SEGMENT_W] = carry ? carried[SEGMENT_W-1:0] : plain[SEGMENT_W-1:0];
      carry = carry ? carried[SEGMENT_W] : plain[SEGMENT_W];
    end
    if (enable) product <= P_W'(result);
  end

endmodule
