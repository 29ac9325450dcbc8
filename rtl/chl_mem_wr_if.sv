// Ring write client port of the memory engine

interface chl_mem_wr_if;
  import chl_pkg::*;

  // Request
  logic req_valid;
  logic req_ready;
  mem_req_t req;

  // Data beats in request order
  logic data_valid;
  logic data_ready;
  logic [AXI_DATA_W-1:0] data;

  // One acknowledgement per burst
  logic ack_valid;
  logic [TAG_W-1:0] ack_tag;
  logic [3:0] ack_beats;
  logic ack_error;

  modport client(
      output req_valid,
      output req,
      input req_ready,
      output data_valid,
      output data,
      input data_ready,
      input ack_valid,
      input ack_tag,
      input ack_beats,
      input ack_error
  );
  modport engine(
      input req_valid,
      input req,
      output req_ready,
      input data_valid,
      input data,
      output data_ready,
      output ack_valid,
      output ack_tag,
      output ack_beats,
      output ack_error
  );
  modport monitor(
      input req_valid,
      input req,
      input req_ready,
      input data_valid,
      input data,
      input data_ready,
      input ack_valid,
      input ack_tag,
      input ack_beats,
      input ack_error
  );
endinterface
