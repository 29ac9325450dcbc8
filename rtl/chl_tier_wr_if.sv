// Tier ring write client port of the memory engine

interface chl_tier_wr_if;
  import chl_pkg::*;
  import chl_tier_pkg::*;

  // One 8-beat burst at a beat offset in the tier's ring
  logic req_valid;
  logic req_ready;
  logic [OFFSET_W-1:0] req_offset;
  logic [PLACE_W-1:0] req_part;
  // Lowest part of the strobe, which runs from req_first to req_part
  logic [PLACE_W-1:0] req_first;
  logic [TAG_W-1:0] req_tag;

  // Partial data beats in request order
  logic data_valid;
  logic data_ready;
  logic [AXI_DATA_W-1:0] data;
  logic [AXI_STRB_W-1:0] strb;

  // One acknowledgement per burst
  logic ack_valid;
  logic [TAG_W-1:0] ack_tag;
  logic [ACK_BEATS_W-1:0] ack_beats;
  logic ack_error;

  modport client(
      output req_valid,
      output req_offset,
      output req_part,
      output req_first,
      output req_tag,
      input req_ready,
      output data_valid,
      output data,
      output strb,
      input data_ready,
      input ack_valid,
      input ack_tag,
      input ack_beats,
      input ack_error
  );
  modport engine(
      input req_valid,
      input req_offset,
      input req_part,
      input req_first,
      input req_tag,
      output req_ready,
      input data_valid,
      input data,
      input strb,
      output data_ready,
      output ack_valid,
      output ack_tag,
      output ack_beats,
      output ack_error
  );
  modport monitor(
      input req_valid,
      input req_offset,
      input req_part,
      input req_first,
      input req_tag,
      input req_ready,
      input data_valid,
      input data,
      input strb,
      input data_ready,
      input ack_valid,
      input ack_tag,
      input ack_beats,
      input ack_error
  );
endinterface
