// Boxcar search finished trials

interface chl_bxs_trial_if #(
    parameter int ADDR_W = 12
);
  import chl_bxs_pkg::*;

  logic push;
  logic [ADDR_W-1:0] addr;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] outliers;
  logic signed [SUM1_W-1:0] sum1;
  logic signed [SUM1_W-1:0] sum1_negated;
  logic [SUM2_W-1:0] sum2;

  // Statistics in use and the veto rule
  logic use_valid;
  logic signed [MU_W-1:0] use_mu;
  logic [SIGMA_W-1:0] use_sigma;
  logic span;

  modport source(
      output push,
      output addr,
      output count,
      output outliers,
      output sum1,
      output sum1_negated,
      output sum2,
      output use_valid,
      output use_mu,
      output use_sigma,
      output span
  );
  modport sink(
      input push,
      input addr,
      input count,
      input outliers,
      input sum1,
      input sum1_negated,
      input sum2,
      input use_valid,
      input use_mu,
      input use_sigma,
      input span
  );
endinterface
