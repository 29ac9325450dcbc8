// Ring read client port of the memory engine

interface chl_mem_rd_if;
  import chl_pkg::*;

  // Request
  logic req_valid;
  logic req_ready;
  mem_req_t req;

  // Returned beats, no back-pressure
  logic rsp_valid;
  logic [TAG_W-1:0] rsp_tag;
  logic [RUN_W-1:0] rsp_beat;
  logic [AXI_DATA_W-1:0] rsp_data;
  logic rsp_error;

  modport client(
      output req_valid,
      output req,
      input req_ready,
      input rsp_valid,
      input rsp_tag,
      input rsp_beat,
      input rsp_data,
      input rsp_error
  );
  modport engine(
      input req_valid,
      input req,
      output req_ready,
      output rsp_valid,
      output rsp_tag,
      output rsp_beat,
      output rsp_data,
      output rsp_error
  );
  modport monitor(
      input req_valid,
      input req,
      input req_ready,
      input rsp_valid,
      input rsp_tag,
      input rsp_beat,
      input rsp_data,
      input rsp_error
  );
endinterface
