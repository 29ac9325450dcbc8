// Packet class, from the classifier to the window

interface chl_ingest_class_if #(
    parameter int NUM_CHANNELS = 1024
);
  import chl_pkg::*;
  import chl_ingest_pkg::*;

  localparam int NUM_GROUPS = NUM_CHANNELS / GROUP_CHANNELS;

  // Window base that packets are measured from
  logic [INDEX_W-1:0] window_base;

  // Class of the packet in progress
  class_e kind;
  logic [INDEX_W-1:0] index;
  logic [NUM_GROUPS-1:0] mask;
  logic dup;
  logic write_ok;
  logic invalid;
  logic empties;

  modport classifier(
      output window_base,
      output kind,
      output index,
      output mask,
      output dup,
      output write_ok,
      output invalid,
      output empties
  );
  modport window(
      input window_base,
      input kind,
      input index,
      input mask,
      input dup,
      input write_ok,
      input invalid,
      input empties
  );
endinterface
