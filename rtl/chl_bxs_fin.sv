// Boxcar statistics finalization

module chl_bxs_fin
  import chl_pkg::*;
#(
    parameter int ADDR_W = 12,
    parameter int COUNT_W = 9,
    parameter int SUM1_W = 27,
    parameter int SUM2_W = 43,
    parameter int MU_W = 27,
    parameter int SIGMA_W = 26,
    parameter int NUM_W = 55,
    parameter int DEN_W = 29,
    parameter int QUO_W = 39,
    parameter int DEPTH = 4,
    localparam int STATE_W = MU_W + SIGMA_W + 2,
    localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the statistics fields of the configuration are read here
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Accumulators of a finished DM trial
    input logic push,
    input logic [ADDR_W-1:0] push_addr,
    input logic [COUNT_W-1:0] push_count,
    input logic [COUNT_W-1:0] push_outliers,
    input logic signed [SUM1_W-1:0] push_sum1,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the magnitude bits of the negated sum are read
    input logic signed [SUM1_W-1:0] push_sum1_negated,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [SUM2_W-1:0] push_sum2,
    input logic push_use_valid,
    input logic signed [MU_W-1:0] push_use_mu,
    input logic [SIGMA_W-1:0] push_use_sigma,
    input logic push_span,
    output logic [LEVEL_W-1:0] level,

    // Shared divider
    output logic request,
    output logic request_var,
    output logic [NUM_W-1:0] numerator,
    output logic [DEN_W-1:0] denominator,
    input logic grant,
    input logic mean_valid,
    input logic var_valid,
    input logic [QUO_W-1:0] quotient,

    // State write-back
    output logic state_wr_en,
    output logic [ADDR_W-1:0] state_wr_addr,
    output logic [STATE_W-1:0] state_wr_data
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int ABS1_W = SUM1_W - 1;
  localparam int SQUARE_W = 2 * ABS1_W;
  localparam int MOMENT_W = COUNT_W + SUM2_W;
  localparam int RAD_W = 2 * SIGMA_W;
  localparam int SQRT_SHIFT = 12;
  localparam int MOMENT_SEGMENT_W = 13;
  localparam int MOMENT_SEGMENTS = (MOMENT_W + MOMENT_SEGMENT_W - 1) / MOMENT_SEGMENT_W;
  localparam int MOMENT_PADDED_W = MOMENT_SEGMENTS * MOMENT_SEGMENT_W;
  localparam int STEP_W = MU_W + 1;
  localparam int LIMIT_SHIFT = 2;

  typedef enum logic [2:0] {
    FIN_IDLE,
    FIN_MUL,
    FIN_FORM,
    FIN_MEAN,
    FIN_VAR,
    FIN_WAIT
  } fin_state_e;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] outliers;
    logic [COUNT_W-1:0] total;
    logic negative;
    logic [ABS1_W-1:0] sum1_abs;
    logic [SUM2_W-1:0] sum2;
    logic use_valid;
    logic signed [MU_W-1:0] use_mu;
    logic [SIGMA_W-1:0] use_sigma;
    logic span;
  } record_t;

  // Subtract in segments of 13 bits that form the difference both with and without a borrow
  // in, so the borrow crosses each segment through one multiplexer
  function automatic logic [MOMENT_W-1:0] moment_difference(input logic [MOMENT_W-1:0] minuend,
                                                            input logic [MOMENT_W-1:0] subtrahend);
    logic [MOMENT_PADDED_W-1:0] minuend_padded;
    logic [MOMENT_PADDED_W-1:0] subtrahend_padded;
    logic [MOMENT_PADDED_W-1:0] result;
    logic [MOMENT_SEGMENT_W:0] plain;
    logic [MOMENT_SEGMENT_W:0] borrowed;
    logic borrow;
    minuend_padded = MOMENT_PADDED_W'(minuend);
    subtrahend_padded = MOMENT_PADDED_W'(subtrahend);
    borrow = 1'b0;
    for (int s = 0; s < MOMENT_SEGMENTS; s++) begin
      plain = {1'b0, minuend_padded[s*MOMENT_SEGMENT_W+:MOMENT_SEGMENT_W]} -
          {1'b0, subtrahend_padded[s*MOMENT_SEGMENT_W+:MOMENT_SEGMENT_W]};
      borrowed = {1'b0, minuend_padded[s*MOMENT_SEGMENT_W+:MOMENT_SEGMENT_W]} -
          {1'b0, subtrahend_padded[s*MOMENT_SEGMENT_W+:MOMENT_SEGMENT_W]} -
          (MOMENT_SEGMENT_W + 1)'(1);
      result[s*MOMENT_SEGMENT_W+:MOMENT_SEGMENT_W] =
          borrow ? borrowed[MOMENT_SEGMENT_W-1:0] : plain[MOMENT_SEGMENT_W-1:0];
      borrow = borrow ? borrowed[MOMENT_SEGMENT_W] : plain[MOMENT_SEGMENT_W];
    end
    return MOMENT_W'(result);
  endfunction

  record_t records[DEPTH];
  record_t push_record;
  record_t head;
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [PTR_W-1:0] rd_next;
  logic pop;

  fin_state_e state;
  logic [NUM_W-1:0] mean_num;
  logic [NUM_W-1:0] var_num;
  logic [MU_W-2:0] mean_abs;
  logic [MOMENT_W-1:0] moment;
  logic [SQUARE_W-1:0] square;
  logic [2*COUNT_W-1:0] count_sq;
  logic root_valid;
  logic [SIGMA_W-1:0] root;
  logic [RAD_W-1:0] radicand;
  logic stats_ok;
  logic [COUNT_W+7:0] outlier_scaled;
  logic [COUNT_W+7:0] outlier_limit;
  logic heavy_tail;
  logic signed [MU_W-1:0] use_mu;
  logic signed [MU_W-1:0] block_mu;
  logic signed [STEP_W-1:0] mean_limit;
  logic signed [STEP_W-1:0] mu_upper;
  logic signed [STEP_W-1:0] mu_lower;
  logic signed [MU_W-1:0] next_mu;

  // Queue finished DM trials
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      level  <= '0;
    end else begin
      if (push) wr_ptr <= (wr_ptr == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
      rd_ptr <= rd_next;
      level  <= level + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  always_comb begin
    push_record.addr = push_addr;
    push_record.count = push_count;
    push_record.outliers = push_outliers;
    push_record.total = push_count + push_outliers;
    push_record.negative = push_sum1[SUM1_W-1];
    push_record.sum1_abs = push_sum1[SUM1_W-1] ? ABS1_W'(push_sum1_negated) : ABS1_W'(push_sum1);
    push_record.sum2 = push_sum2;
    push_record.use_valid = push_use_valid;
    push_record.use_mu = push_use_mu;
    push_record.use_sigma = push_use_sigma;
    push_record.span = push_span;
  end

  always_ff @(posedge clk) begin
    if (push) records[wr_ptr] <= push_record;
  end

  // Keep a registered copy of the queue head for the multipliers. It takes the entry that
  // the head will point at after this cycle, including one written in this cycle, so it
  // always equals records[rd_ptr].
  assign rd_next = !pop ? rd_ptr : (rd_ptr == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;

  always_ff @(posedge clk) begin
    head <= (push && wr_ptr == rd_next) ? push_record : records[rd_next];
  end

  // Form n S2, S1 squared and n squared
  chl_bxs_mul #(
      .A_W(SUM2_W),
      .B_W(COUNT_W)
  ) u_moment (
      .clk(clk),
      .enable(1'b1),
      .a(head.sum2),
      .b(head.count),
      .product(moment)
  );

  chl_bxs_mul #(
      .A_W(ABS1_W),
      .B_W(ABS1_W)
  ) u_square (
      .clk(clk),
      .enable(1'b1),
      .a(head.sum1_abs),
      .b(head.sum1_abs),
      .product(square)
  );

  chl_bxs_mul #(
      .A_W(COUNT_W),
      .B_W(COUNT_W)
  ) u_count_sq (
      .clk(clk),
      .enable(1'b1),
      .a(head.count),
      .b(head.count),
      .product(count_sq)
  );

  // Step through one DM trial at a time
  always_ff @(posedge clk) begin
    if (!rst_n) state <= FIN_IDLE;
    else begin
      unique case (state)
        FIN_IDLE: if (level != '0) state <= FIN_MUL;
        FIN_MUL:  state <= FIN_FORM;
        FIN_FORM: state <= FIN_MEAN;
        FIN_MEAN: if (grant) state <= FIN_VAR;
        FIN_VAR:  if (grant) state <= FIN_WAIT;
        FIN_WAIT: if (root_valid) state <= FIN_IDLE;
        default:  state <= FIN_IDLE;
      endcase
    end
  end

  assign pop = state == FIN_WAIT && root_valid;

  // Build both numerators once the products have settled
  always_ff @(posedge clk) begin
    if (state == FIN_FORM) begin
      mean_num <= NUM_W'({head.sum1_abs, 8'd0}) + NUM_W'(head.count[COUNT_W-1:1]);
      var_num  <= NUM_W'({moment_difference(moment, MOMENT_W'(square)), 4'd0});
    end
  end

  assign request = state == FIN_MEAN || state == FIN_VAR;
  assign request_var = state == FIN_VAR;
  assign numerator = state == FIN_VAR ? var_num : mean_num;
  assign denominator = state == FIN_VAR ? DEN_W'(count_sq) : DEN_W'(head.count);

  // Hold the mean until sigma is known
  always_ff @(posedge clk) begin
    if (mean_valid) mean_abs <= quotient[MU_W-2:0];
  end

  // Limit the mean to the range from zero to the mean in use, widened by a quarter of sigma,
  // except in the span of a storm veto
  // These stages run free. The quotient of the mean is held until the pop, which comes only
  // after the square root, so they settle long before the write.
  assign use_mu = head.use_mu;
  assign mean_limit = STEP_W'(head.use_sigma >> LIMIT_SHIFT);

  always_ff @(posedge clk) begin
    block_mu <= head.negative ? MU_W'(-MU_W'(mean_abs)) : MU_W'(mean_abs);
    mu_upper <= (use_mu > 0 ? STEP_W'(use_mu) : STEP_W'(0)) + mean_limit;
    mu_lower <= (use_mu < 0 ? STEP_W'(use_mu) : STEP_W'(0)) - mean_limit;
    if (!head.use_valid || head.span) next_mu <= block_mu;
    else if (STEP_W'(block_mu) > mu_upper) next_mu <= MU_W'(mu_upper);
    else if (STEP_W'(block_mu) < mu_lower) next_mu <= MU_W'(mu_lower);
    else next_mu <= block_mu;
  end

  // Take sigma from 4096 var
  assign radicand = RAD_W'({quotient, SQRT_SHIFT'(0)});

  chl_bxs_sqrt #(
      .ROOT_W(SIGMA_W)
  ) u_sqrt (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(var_valid),
      .radicand(radicand),
      .out_valid(root_valid),
      .root(root)
  );

  // Write the statistics for the next block
  assign stats_ok = head.count != '0 && head.count >= cfg.bxs_min_count && root != '0;
  assign outlier_scaled = {head.outliers, 8'd0};

  chl_bxs_mul #(
      .A_W(COUNT_W),
      .B_W(8)
  ) u_outlier_limit (
      .clk(clk),
      .enable(1'b1),
      .a(head.total),
      .b(cfg.bxs_out_frac),
      .product(outlier_limit)
  );

  always_ff @(posedge clk) begin
    if (state == FIN_FORM) heavy_tail <= outlier_scaled > outlier_limit;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) state_wr_en <= 1'b0;
    else state_wr_en <= pop;
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      state_wr_addr <= head.addr;
      state_wr_data[STATE_W-1] <= !stats_ok || heavy_tail;
      state_wr_data[STATE_W-2] <= stats_ok;
      state_wr_data[MU_W+:SIGMA_W] <= stats_ok ? root : '0;
      state_wr_data[MU_W-1:0] <= stats_ok ? next_mu : '0;
    end
  end

endmodule
