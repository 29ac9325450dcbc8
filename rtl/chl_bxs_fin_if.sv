// Boxcar search finalization on the shared divider

interface chl_bxs_fin_if;
  import chl_bxs_pkg::*;

  logic request;
  logic request_var;
  logic [FIN_NUM_W-1:0] numerator;
  logic [DIVISOR_W-1:0] denominator;
  logic grant;
  logic mean_valid;
  logic var_valid;
  logic [QUO_W-1:0] quotient;

  modport client(
      output request,
      output request_var,
      output numerator,
      output denominator,
      input grant,
      input mean_valid,
      input var_valid,
      input quotient
  );
  modport divider(
      input request,
      input request_var,
      input numerator,
      input denominator,
      output grant,
      output mean_valid,
      output var_valid,
      output quotient
  );
endinterface
