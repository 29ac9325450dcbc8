// Parsed packet, from the stream parser to the window

interface chl_ingest_pkt_if #(
    parameter int NUM_CHANNELS = 1024
);
  import chl_pkg::*;

  localparam int NUM_GROUPS = NUM_CHANNELS / GROUP_CHANNELS;
  localparam int GROUP_BITS = $clog2(NUM_GROUPS);
  localparam int BEAT_COUNT_W = GROUP_BITS + 1;

  // Parser state
  logic at_header;
  logic in_payload;

  // Header fields of the packet in progress
  logic [HDR_INDEX_W-1:0] hdr_index;
  logic [GROUP_W-1:0] hdr_group;
  logic [BEAT_COUNT_W-1:0] hdr_beats;
  logic hdr_invalid;

  // One-cycle steps of the packet
  logic class_pending;
  logic commit_pending;
  logic abandon_pending;

  // Payload beat to write
  logic write_pending;
  logic [GROUP_BITS-1:0] write_group;
  logic [AXIS_W-1:0] write_data;

  modport parser(
      output at_header,
      output in_payload,
      output hdr_index,
      output hdr_group,
      output hdr_beats,
      output hdr_invalid,
      output class_pending,
      output commit_pending,
      output abandon_pending,
      output write_pending,
      output write_group,
      output write_data
  );
  modport classifier(
      input in_payload,
      input hdr_index,
      input hdr_group,
      input hdr_beats,
      input hdr_invalid,
      input class_pending
  );
  modport window(
      input at_header,
      input class_pending,
      input commit_pending,
      input abandon_pending,
      input write_pending,
      input write_group,
      input write_data
  );
endinterface
