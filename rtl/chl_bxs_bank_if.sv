// Boxcar search thresholds in use

interface chl_bxs_bank_if;
  import chl_pkg::*;
  import chl_bxs_pkg::*;

  // One bank per trial in turn
  logic signed [MU_W-1:0] mu[2];
  logic [1:0] valid;
  logic [1:0] clip_off;
  logic [CLIP_W-1:0] clip[2];
  logic [DIVISOR_W-1:0] divisor[2][NUM_WIDTHS];
  logic signed [TH_W-1:0] threshold[2][NUM_WIDTHS];
  acc_t acc[2];

  modport source(
      output mu,
      output valid,
      output clip_off,
      output clip,
      output divisor,
      output threshold,
      output acc
  );
  modport sink(
      input mu,
      input valid,
      input clip_off,
      input clip,
      input divisor,
      input threshold,
      input acc
  );
endinterface
