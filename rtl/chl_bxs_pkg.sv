// Boxcar search widths and types

package chl_bxs_pkg;
  import chl_pkg::*;

  localparam int X_W = S2_SUM_W;
  localparam int BOX_W = 24;
  localparam int MU_W = 27;
  localparam int SIGMA_W = 26;
  localparam int DIVISOR_W = 29;
  localparam int TH_W = 40;
  localparam int EXCESS_W = 34;
  localparam int CLIP_W = SIGMA_W + 8;
  localparam int COUNT_W = 9;
  localparam int SUM1_W = 27;
  localparam int SUM2_W = 43;
  localparam int FIN_NUM_W = 55;
  localparam int QUO_W = 39;
  localparam int STAGES = 7;
  localparam int FIN_DEPTH = 4;
  localparam int FIN_LEVEL_W = $clog2(FIN_DEPTH + 1);
  localparam int SPAN_GAP_W = SWEEP_W - BLOCK_W + 1;
  localparam int SPAN_LIMIT_W = SWEEP_W + 3;

  // Sums of a trial, kept between the passes of a tier super-block
  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] outliers;
    logic signed [SUM1_W-1:0] sum1;
    logic [SUM2_W-1:0] sum2;
  } acc_t;

  localparam int ACC_W = $bits(acc_t);

endpackage
