// Normalizer channel lane

module chl_norm_lane
  import chl_pkg::*;
  import chl_norm_gain_pkg::*;
#(
    localparam int ACC_FRAC = 12,
    localparam int MEAN_ACC_W = MEAN_W + ACC_FRAC,
    localparam int VAR_ACC_W = VAR_W + ACC_FRAC,
    localparam int D_W = MEAN_W + 1,
    localparam int COUNT_W = TILE_W + 1,
    localparam int WARM_W = 7,
    localparam int S2_W = 19,
    localparam int S4_W = 33
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] alpha_shift,
    input logic [7:0] clip_sq,
    input logic [VAR_W-1:0] seed_var,
    input logic [7:0] kurt_low,
    input logic [7:0] kurt_high,

    // Sample and state, one cycle after the state RAM output is registered
    input logic in_valid,
    input logic [RAW_W-1:0] in_sample,
    input logic in_flagged,
    input logic in_seeded,
    input logic in_tile_first,
    input logic in_tile_last,
    input logic [MEAN_ACC_W-1:0] in_mean,
    input logic [VAR_ACC_W-1:0] in_var,
    input logic [GAIN_W-1:0] in_gain,
    input logic [WARM_W-1:0] in_warm,
    input logic [COUNT_W-1:0] in_count,
    input logic [COUNT_W-1:0] in_clips,
    input logic [S2_W-1:0] in_s2,
    input logic [S4_W-1:0] in_s4,

    // Output value for the zero-DM sum, three cycles after the input
    output logic signed [NORM_W-1:0] early_value,
    output logic early_counted,
    output logic clip_event,

    // Result and new state, eleven cycles after the input
    output logic out_valid,
    output logic signed [NORM_W-1:0] out_value,
    output logic out_tile_mask,
    output logic out_seeded,
    output logic reseed_event,
    output logic kurtosis_event,
    output logic [MEAN_ACC_W-1:0] out_mean,
    output logic [VAR_ACC_W-1:0] out_var,
    output logic [GAIN_W-1:0] out_gain,
    output logic [WARM_W-1:0] out_warm,
    output logic [COUNT_W-1:0] out_count,
    output logic [COUNT_W-1:0] out_clips,
    output logic [S2_W-1:0] out_s2,
    output logic [S4_W-1:0] out_s4
);

  localparam int LAST = 13;
  localparam int DG_W = D_W + GAIN_W;
  localparam int DD_W = 2 * MEAN_W;
  localparam int CV_W = 8 + VAR_W;
  localparam int R2_W = 14;
  localparam int R4_W = 2 * R2_W;
  localparam int S2SQ_W = 2 * S2_W;
  localparam int KS4_W = S4_W + COUNT_W + 4;
  localparam int KSQ_W = S2SQ_W + 8;
  localparam int VAR_LOW_W = VAR_ACC_W / 2;
  localparam int VAR_HIGH_W = VAR_ACC_W - VAR_LOW_W;
  localparam int SHIFT_W = 5;
  localparam int STEP_W = 4;
  localparam logic [STEP_W-1:0] ALPHA_MAX = STEP_W'(ACC_FRAC);
  localparam logic [WARM_W-1:0] WARM_FULL = WARM_W'(64);
  localparam logic [COUNT_W-1:0] MIN_TILE_COUNT = COUNT_W'(16);
  localparam logic signed [DG_W-1:0] ROUND_HALF = DG_W'(1) <<< (GAIN_FRAC - 1);
  localparam logic signed [DG_W-GAIN_FRAC-1:0] VALUE_MAX = 127;
  localparam logic signed [DG_W-GAIN_FRAC-1:0] VALUE_MIN = -127;

  // Fields that ride along the whole lane
  typedef struct packed {
    logic valid;
    logic [RAW_W-1:0] sample;
    logic flagged;
    logic seeded;
    logic counted;
    logic seeding;
    logic tile_last;
    logic [MEAN_ACC_W-1:0] mean;
    logic [VAR_ACC_W-1:0] variance;
    logic [GAIN_W-1:0] gain;
    logic [WARM_W-1:0] warm;
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] clips;
    logic [S2_W-1:0] s2;
    logic [S4_W-1:0] s4;
  } carry_t;

  carry_t carry[4:LAST];

  // Stage 3: deviation and step shift
  logic [MEAN_W-1:0] mean3;
  logic [VAR_W-1:0] var3;
  logic signed [D_W-1:0] dev3;
  logic [STEP_W-1:0] warm_length3;
  logic [STEP_W-1:0] alpha3;
  logic [STEP_W-1:0] step_shift3;
  logic [VAR_ACC_W-1:0] var_drop3;

  // Stage 4: partial products
  logic signed [D_W+10-1:0] dg_low4;
  logic signed [D_W+10-1:0] dg_high4;
  logic [8+12-1:0] cv_low4;
  logic [8+12-1:0] cv_high4;
  logic signed [D_W-1:0] dev4;
  logic [STEP_W-1:0] step_shift4;
  logic [VAR_ACC_W-1:0] var_drop4;

  // Stage 5: products
  logic signed [DG_W-1:0] dg5;
  logic [DD_W-1:0] dd5;
  logic [CV_W-1:0] cv5;
  logic [MEAN_ACC_W-1:0] mean_step5;
  logic [STEP_W-1:0] step_shift5;
  logic [VAR_ACC_W-1:0] var_base5;
  logic [VAR_ACC_W-1:0] var_rise5;

  // Stage 6: value, clip and mean
  logic signed [NORM_W-1:0] value6;
  logic clipped6;
  logic [MEAN_ACC_W-1:0] mean6;
  logic [VAR_LOW_W-1:0] var_low6;
  logic var_carry6;
  logic [VAR_HIGH_W-1:0] var_base_high6;
  logic [VAR_HIGH_W-1:0] var_rise_high6;
  logic [VAR_HIGH_W:0] var_high6;
  logic var_overflow6;

  // Stage 7: variance, square and warm-up
  logic signed [NORM_W-1:0] value7;
  logic clipped7;
  logic [MEAN_ACC_W-1:0] mean7;
  logic [VAR_ACC_W-1:0] var7;
  logic [VAR_W-1:0] var_value7;
  logic [WARM_W-1:0] warm7;
  logic update7;
  logic [R2_W-1:0] r2_7;

  // Stage 8: gain index, fourth-power partials, tile sums
  logic [SHIFT_W-1:0] exponent8;
  logic [6:0] mantissa8;
  logic small8;
  logic [R2_W+7-1:0] r4_low8;
  logic [R2_W+7-1:0] r4_high8;

  // Stage 9 onwards
  logic [GAIN_W-1:0] gain9;
  logic [R4_W-1:0] r4_9;
  logic [S2_W+10-1:0] sq_low10;
  logic [S2_W+9-1:0] sq_high10;
  logic [S2SQ_W-1:0] s2sq11;
  logic [S4_W+COUNT_W-1:0] ks4_product12;
  logic [KS4_W-1:0] ks4_13;
  logic [KSQ_W-1:0] high_sq13;
  logic [KSQ_W-1:0] low_sq13;

  // Values and state that wait for the tile decision
  logic signed [NORM_W-1:0] value_delay[8:LAST];
  logic clipped_delay[8:LAST];
  logic update8;
  logic [MEAN_ACC_W-1:0] mean_delay[8:LAST];
  logic [VAR_ACC_W-1:0] var_delay[8:LAST];
  logic [7:0] small_index8;
  logic [WARM_W-1:0] warm_delay[8:LAST];
  logic [GAIN_W-1:0] gain_delay[10:LAST];
  logic [MEAN_W-1:0] below3;
  logic [MEAN_W-1:0] magnitude3;

  function automatic logic signed [NORM_W-1:0] saturate(input logic signed [DG_W-1:0] product);
    /* verilator lint_off UNUSEDSIGNAL */
    // The shifted product fits its low bits
    logic signed [DG_W-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [DG_W-GAIN_FRAC-1:0] scaled;
    shifted = (product + ROUND_HALF) >>> GAIN_FRAC;
    scaled  = $signed(shifted[DG_W-GAIN_FRAC-1:0]);
    if (scaled > VALUE_MAX) return NORM_W'(VALUE_MAX);
    if (scaled < VALUE_MIN) return NORM_W'(VALUE_MIN);
    return NORM_W'(scaled);
  endfunction

  // Drop the accumulator fractions
  assign mean3 = in_mean[MEAN_ACC_W-1:ACC_FRAC];
  assign var3 = in_var[VAR_ACC_W-1:ACC_FRAC];

  // Take the magnitude from two subtractions side by side
  assign dev3 = $signed({1'b0, in_sample, 8'h00}) - $signed({1'b0, mean3});
  assign below3 = mean3 - {in_sample, 8'h00};
  assign magnitude3 = dev3[D_W-1] ? below3 : dev3[MEAN_W-1:0];

  // Pick the step shift, which follows the bit length of the count during warm-up. Settings
  // above 12 act as 12, so the step never drops accumulator bits.
  always_comb begin
    warm_length3 = '0;
    for (int bit_index = 0; bit_index < WARM_W - 1; bit_index++) begin
      if (in_warm[bit_index]) warm_length3 = STEP_W'(bit_index + 1);
    end
    alpha3 = (alpha_shift > ALPHA_MAX) ? ALPHA_MAX : alpha_shift;
    if (in_warm < WARM_FULL && warm_length3 < alpha3) begin
      step_shift3 = ALPHA_MAX - warm_length3;
    end else begin
      step_shift3 = ALPHA_MAX - alpha3;
    end
  end

  assign var_drop3 = VAR_ACC_W'(var3) << step_shift3;

  // Register the lane inputs and start the products
  always_ff @(posedge clk) begin
    dev4 <= dev3;
    step_shift4 <= step_shift3;
    var_drop4 <= var_drop3;
    dg_low4 <= dev3 * $signed({1'b0, in_gain[9:0]});
    dg_high4 <= dev3 * $signed({1'b0, in_gain[GAIN_W-1:10]});
    cv_low4 <= clip_sq * var3[11:0];
    cv_high4 <= clip_sq * var3[VAR_W-1:12];
  end

  // Pass the common fields along, adding the tile sums on the way
  always_ff @(posedge clk) begin
    carry[4].valid <= in_valid;
    carry[4].sample <= in_sample;
    carry[4].flagged <= in_flagged;
    carry[4].seeded <= in_seeded;
    carry[4].counted <= !in_flagged && in_seeded;
    carry[4].seeding <= !in_flagged && !in_seeded;
    carry[4].tile_last <= in_tile_last;
    carry[4].mean <= in_mean;
    carry[4].variance <= in_var;
    carry[4].gain <= in_gain;
    carry[4].warm <= in_warm;
    carry[4].count <= in_tile_first ? '0 : in_count;
    carry[4].clips <= in_tile_first ? '0 : in_clips;
    carry[4].s2 <= in_tile_first ? '0 : in_s2;
    carry[4].s4 <= in_tile_first ? '0 : in_s4;
    for (int stage = 5; stage <= LAST; stage++) carry[stage] <= carry[stage-1];
    carry[8].count <= carry[7].count + COUNT_W'(carry[7].counted);
    carry[8].clips <= carry[7].clips + COUNT_W'(clipped7);
    carry[8].s2 <= carry[7].s2 + (carry[7].counted ? S2_W'(r2_7) : '0);
    carry[10].s4 <= carry[9].s4 + (carry[9].counted ? S4_W'(r4_9) : '0);
    if (!rst_n) begin
      for (int stage = 4; stage <= LAST; stage++) carry[stage].valid <= 1'b0;
    end
  end

  // Square the deviation in carry-save form
  chl_bxs_mul #(
      .A_W(MEAN_W),
      .B_W(MEAN_W)
  ) u_square (
      .clk(clk),
      .enable(1'b1),
      .a(magnitude3),
      .b(magnitude3),
      .product(dd5)
  );

  // Finish the products, scale the mean step and take the old variance's share off
  always_ff @(posedge clk) begin
    mean_step5 <= MEAN_ACC_W'(dev4) << step_shift4;
    step_shift5 <= step_shift4;
    var_base5 <= carry[4].variance - var_drop4;
    dg5 <= DG_W'(dg_low4) + (DG_W'(dg_high4) <<< 10);
    cv5 <= CV_W'(cv_low4) + (CV_W'(cv_high4) << 12);
  end

  // The variance update is formed as (V - v 2^s) + (d^2 >> 8) 2^s with s = 12 - a. Neither term
  // is negative, so only the upper limit can apply, and the sum is added in two halves over
  // stages 6 and 7 to keep the carry chain short.
  assign var_rise5 = VAR_ACC_W'(dd5[DD_W-1:8]) << step_shift5;

  // Form the value, the clip decision, the new mean and the low half of the variance
  always_ff @(posedge clk) begin
    value6 <= saturate(dg5);
    clipped6 <= carry[5].counted && carry[5].warm == WARM_FULL &&
        ({6'h00, dd5, 2'b00} > {cv5, 8'h00});
    mean6 <= carry[5].mean + mean_step5;
    {var_carry6, var_low6} <= {1'b0, var_base5[VAR_LOW_W-1:0]} + {1'b0, var_rise5[VAR_LOW_W-1:0]};
    var_base_high6 <= var_base5[VAR_ACC_W-1:VAR_LOW_W];
    var_rise_high6 <= var_rise5[VAR_ACC_W-1:VAR_LOW_W];
  end

  assign early_value = (carry[6].counted && !clipped6) ? value6 : '0;
  assign early_counted = carry[6].valid && carry[6].counted;
  assign clip_event = carry[6].valid && clipped6;

  assign var_high6 = {1'b0, var_base_high6} + {1'b0, var_rise_high6} +
      (VAR_HIGH_W + 1)'(var_carry6);
  assign var_overflow6 = var_high6[VAR_HIGH_W];

  // Finish the variance and update the warm-up count
  always_ff @(posedge clk) begin
    logic update;
    update = carry[6].counted && !clipped6;
    update7 <= update;
    value7 <= value6;
    clipped7 <= clipped6;
    r2_7 <= R2_W'(value6 * value6);
    if (carry[6].seeding) begin
      mean7 <= {carry[6].sample, (MEAN_ACC_W - RAW_W)'(0)};
      var7  <= {seed_var, ACC_FRAC'(0)};
      warm7 <= WARM_W'(1);
    end else if (update) begin
      mean7 <= mean6;
      var7  <= var_overflow6 ? '1 : {var_high6[VAR_HIGH_W-1:0], var_low6};
      warm7 <= (carry[6].warm >= WARM_FULL) ? WARM_FULL : carry[6].warm + 1'b1;
    end else begin
      mean7 <= carry[6].mean;
      var7  <= carry[6].variance;
      warm7 <= carry[6].warm;
    end
  end

  assign var_value7 = var7[VAR_ACC_W-1:ACC_FRAC];

  // Locate the leading eight bits of the variance and square the square
  always_ff @(posedge clk) begin
    logic [SHIFT_W-1:0] exponent;
    exponent = '0;
    for (int bit_index = 8; bit_index < VAR_W; bit_index++) begin
      if (var_value7[bit_index]) exponent = SHIFT_W'(bit_index - 7);
    end
    exponent8 <= exponent;
    mantissa8 <= 7'(var_value7 >> exponent);
    small8 <= var_value7 < VAR_W'(256);
    r4_low8 <= r2_7 * r2_7[6:0];
    r4_high8 <= r2_7 * r2_7[R2_W-1:7];
    update8 <= update7;
  end

  assign small_index8 = var_delay[8][ACC_FRAC+7:ACC_FRAC];

  // Read the gain tables
  always_ff @(posedge clk) begin
    logic [GAIN_W-1:0] entry;
    logic [GAIN_MANTISSA_W-1:0] mantissa_gain;
    mantissa_gain = exponent8[0] ? GAIN_ODD[mantissa8] : GAIN_EVEN[mantissa8];
    if (small8) begin
      entry = GAIN_SMALL[small_index8];
    end else begin
      entry = GAIN_W'(mantissa_gain >> exponent8[SHIFT_W-1:1]);
    end
    gain9 <= (carry[8].seeding || update8) ? entry : carry[8].gain;
    r4_9  <= R4_W'(r4_low8) + (R4_W'(r4_high8) << 7);
  end

  // Add the fourth power and square the sum of squares
  always_ff @(posedge clk) begin
    sq_low10  <= carry[9].s2 * carry[9].s2[9:0];
    sq_high10 <= carry[9].s2 * carry[9].s2[S2_W-1:10];
  end

  always_ff @(posedge clk) begin
    s2sq11 <= S2SQ_W'(sq_low10) + (S2SQ_W'(sq_high10) << 10);
  end

  // Weight the fourth-power sum by the count
  chl_bxs_mul #(
      .A_W(S4_W),
      .B_W(COUNT_W)
  ) u_weighted_s4 (
      .clk(clk),
      .enable(1'b1),
      .a(carry[10].s4),
      .b(carry[10].count),
      .product(ks4_product12)
  );

  always_ff @(posedge clk) begin
    ks4_13 <= KS4_W'(ks4_product12) << 4;
  end

  // Scale the squared sum by both kurtosis limits
  chl_bxs_mul #(
      .A_W(S2SQ_W),
      .B_W(8)
  ) u_high_limit (
      .clk(clk),
      .enable(1'b1),
      .a(s2sq11),
      .b(kurt_high),
      .product(high_sq13)
  );

  chl_bxs_mul #(
      .A_W(S2SQ_W),
      .B_W(8)
  ) u_low_limit (
      .clk(clk),
      .enable(1'b1),
      .a(s2sq11),
      .b(kurt_low),
      .product(low_sq13)
  );

  // Delay the values that wait for the decision
  always_ff @(posedge clk) begin
    value_delay[8] <= value7;
    clipped_delay[8] <= clipped7;
    mean_delay[8] <= mean7;
    var_delay[8] <= var7;
    warm_delay[8] <= warm7;
    gain_delay[10] <= gain9;
    for (int stage = 9; stage <= LAST; stage++) begin
      value_delay[stage] <= value_delay[stage-1];
      clipped_delay[stage] <= clipped_delay[stage-1];
      mean_delay[stage] <= mean_delay[stage-1];
      var_delay[stage] <= var_delay[stage-1];
      warm_delay[stage] <= warm_delay[stage-1];
    end
    for (int stage = 11; stage <= LAST; stage++) begin
      gain_delay[stage] <= gain_delay[stage-1];
    end
  end

  // Decide the tile mask and reseed, and hand back the new state
  always_ff @(posedge clk) begin
    logic masked;
    logic seeded_after;
    logic reseed;
    masked = carry[13].count < MIN_TILE_COUNT ||
        (kurt_high != '0 && KSQ_W'(ks4_13) > high_sq13) || (KSQ_W'(ks4_13) < low_sq13);
    seeded_after = carry[13].seeded || carry[13].seeding;
    reseed = seeded_after && carry[13].count >= MIN_TILE_COUNT &&
        carry[13].clips == carry[13].count;
    if (!rst_n) begin
      out_valid <= 1'b0;
      reseed_event <= 1'b0;
      kurtosis_event <= 1'b0;
    end else begin
      out_valid <= carry[13].valid;
      reseed_event <= carry[13].valid && carry[13].tile_last && reseed;
      kurtosis_event <= carry[13].valid && carry[13].tile_last && masked;
    end
    out_value <= (carry[13].counted && !clipped_delay[13]) ? value_delay[13] : '0;
    out_tile_mask <= carry[13].tile_last && masked;
    out_seeded <= seeded_after && !(carry[13].tile_last && reseed);
    out_mean <= mean_delay[13];
    out_var <= var_delay[13];
    out_gain <= gain_delay[13];
    out_warm <= warm_delay[13];
    out_count <= carry[13].count;
    out_clips <= carry[13].clips;
    out_s2 <= carry[13].s2;
    out_s4 <= carry[13].s4;
  end

endmodule
