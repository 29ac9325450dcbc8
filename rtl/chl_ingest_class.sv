// Packet classifier

module chl_ingest_class
  import chl_pkg::*;
  import chl_ingest_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic [FIELD_W-1:0] resync_limit,

    // Window indices
    input logic running,
    input logic completing,
    input logic block_idle,
    input logic [INDEX_W-1:0] head,
    input logic [INDEX_W-1:0] jump_head,
    input logic [INDEX_W-1:0] newest,

    // Window slots
    input logic [NUM_CHANNELS/GROUP_CHANNELS-1:0] present[REORDER_SLOTS],
    input logic [TAG_BITS-1:0] slot_tag[REORDER_SLOTS],
    input logic [REORDER_SLOTS-1:0] slot_used,
    input logic [REORDER_SLOTS-1:0] old_slot,
    input logic drain_active,
    input logic [SLOT_W-1:0] drain_slot,

    // Packet in and class out
    chl_ingest_pkt_if.classifier   pkt,
    chl_ingest_class_if.classifier cls
);

  localparam int NUM_GROUPS = NUM_CHANNELS / GROUP_CHANNELS;
  localparam int BYTE_W = 8;

  logic [INDEX_W-1:0] window_base;
  class_e class_kind;
  logic [INDEX_W-1:0] class_index;
  logic [NUM_GROUPS-1:0] class_mask;
  logic class_dup;
  logic class_write_ok;
  logic class_invalid;
  logic class_empties;

  // Measure distances from the head as it will be once the spectra that the newest index
  // has passed are released. The release of a long gap runs one spectrum per cycle, and
  // packets that arrive meanwhile must not see the lagging head.
  always_ff @(posedge clk) begin
    logic [INDEX_W-1:0] reference;
    logic [INDEX_W-1:0] lead;
    logic [INDEX_W-1:0] ahead;
    logic borrow;
    if (!rst_n) begin
      window_base <= '0;
    end else begin
      reference = completing ? jump_head : head;
      lead = INDEX_W'(index_difference(newest, INDEX_W'(REORDER_DEPTH - 1)));
      {borrow, ahead} = index_difference(newest, reference);
      window_base <= (!borrow && ahead >= WINDOW_SPAN) ? lead : reference;
    end
  end

  // Classify a packet by its distance from the window head
  always_ff @(posedge clk) begin
    logic [INDEX_W-1:0] reference;
    logic [INDEX_W:0] difference;
    logic [HDR_INDEX_W-1:0] diff;
    logic borrow;
    logic [FIELD_W-1:0] upper;
    logic [FIELD_W-1:0] upper_up;
    logic [FIELD_W-1:0] upper_down;
    logic [NUM_GROUPS-1:0] mask;
    logic [SLOT_W-1:0] slot;
    logic held;
    logic in_window;
    if (!rst_n) begin
      class_kind <= CLASS_START;
      class_index <= '0;
      class_mask <= '0;
      class_dup <= 1'b0;
      class_write_ok <= 1'b0;
      class_invalid <= 1'b0;
      class_empties <= 1'b0;
    end else if (!pkt.class_pending) begin
      if (!pkt.in_payload) class_empties <= 1'b0;
    end else begin
      reference = window_base;
      difference = index_difference(INDEX_W'(pkt.hdr_index), INDEX_W'(reference[HDR_INDEX_W-1:0]));
      borrow = difference[INDEX_W];
      diff = difference[HDR_INDEX_W-1:0];
      upper = reference[INDEX_W-1:HDR_INDEX_W];

      // Step the upper bits by bytes, in parallel with the difference
      upper_up = {
        upper[FIELD_W-1:BYTE_W] + BYTE_W'(upper[BYTE_W-1:0] == '1), upper[BYTE_W-1:0] + 1'b1
      };
      upper_down = {
        upper[FIELD_W-1:BYTE_W] - BYTE_W'(upper[BYTE_W-1:0] == '0), upper[BYTE_W-1:0] - 1'b1
      };
      if (!diff[HDR_INDEX_W-1] && borrow) upper = upper_up;
      else if (diff[HDR_INDEX_W-1] && !borrow) upper = upper_down;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        mask[g] = ((GROUP_W + 1)'(g) >= {1'b0, pkt.hdr_group}) &&
            ((GROUP_W + 1)'(g) < {1'b0, pkt.hdr_group} + (GROUP_W + 1)'(pkt.hdr_beats));
      end
      slot = pkt.hdr_index[SLOT_W-1:0];
      held = slot_used[slot] && (old_slot[slot] || slot_tag[slot] != pkt.hdr_index[TAG_MSB:TAG_LSB]);
      in_window = diff[HDR_INDEX_W-1:FIELD_W] == '0 && diff[FIELD_W-1:0] < resync_limit;
      class_empties <= 1'b0;
      class_mask <= mask;
      class_invalid <= pkt.hdr_invalid;
      class_dup <= !held && (present[slot] & mask) != '0;
      if (!running) begin
        class_kind <= CLASS_START;
        class_index <= {{(INDEX_W - HDR_INDEX_W) {1'b0}}, pkt.hdr_index};
        class_write_ok <= !slot_used[slot];
      end else begin
        class_index <= {upper, pkt.hdr_index};
        if (diff[HDR_INDEX_W-1]) begin
          class_kind <= CLASS_STALE;
          class_write_ok <= 1'b0;
        end else if (in_window) begin
          class_kind <= CLASS_WINDOW;
          class_write_ok <= !held && (present[slot] & mask) == '0;
        end else begin
          class_kind <= CLASS_RESTART;

          // Admit into a slot that the restart empties when no block is in progress
          class_empties <= block_idle;
          class_write_ok <= !slot_used[slot] ||
              (block_idle && !(drain_active && drain_slot == slot));
        end
      end
    end
  end

  assign cls.window_base = window_base;
  assign cls.kind = class_kind;
  assign cls.index = class_index;
  assign cls.mask = class_mask;
  assign cls.dup = class_dup;
  assign cls.write_ok = class_write_ok;
  assign cls.invalid = class_invalid;
  assign cls.empties = class_empties;

endmodule
