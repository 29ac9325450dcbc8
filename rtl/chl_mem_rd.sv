// Memory engine read tracker

module chl_mem_rd
  import chl_pkg::*;
#(
    parameter int SLOTS = RD_SLOTS,
    parameter int DATA_W = AXI_DATA_W,
    parameter int TIMER_W = 24,
    localparam int CLIENTS = 2,
    localparam int BURST_LEN_W = $clog2(AXI_MAX_BURST),
    localparam int SLOT_ID_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,
    input logic [TIMER_W-1:0] timeout,

    // Bursts from the run splitter
    input logic burst_valid,
    output logic burst_ready,
    input logic [AXI_ADDR_W-1:0] burst_addr,
    input logic [BURST_LEN_W-1:0] burst_len,
    input logic [RUN_W-1:0] burst_beat,
    input logic [TAG_W-1:0] burst_tag,
    input logic burst_client,

    // Read address
    output logic ar_valid,
    input logic ar_ready,
    output logic [SLOT_ID_W-1:0] ar_id,
    output logic [AXI_ADDR_W-1:0] ar_addr,
    output logic [BURST_LEN_W-1:0] ar_len,

    // Read data
    input logic r_valid,
    output logic r_ready,
    input logic [AXI_ID_W-1:0] r_id,
    input logic [DATA_W-1:0] r_data,
    input logic [1:0] r_resp,

    // Returned beats per client
    output logic [CLIENTS-1:0] rsp_valid,
    output logic [CLIENTS-1:0][TAG_W-1:0] rsp_tag,
    output logic [CLIENTS-1:0][RUN_W-1:0] rsp_beat,
    output logic [CLIENTS-1:0][DATA_W-1:0] rsp_data,
    output logic [CLIENTS-1:0] rsp_error,
    output logic [CLIENTS-1:0][SLOT_ID_W:0] rsp_slot,

    output logic idle,
    output logic rresp_event,
    output logic stray_event,
    output logic timeout_event,
    output logic quarantine_event
);

  localparam int COUNT_W = BURST_LEN_W + 1;
  localparam logic [SLOT_ID_W:0] NO_SLOT = {1'b1, {SLOT_ID_W{1'b0}}};

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_RESERVED,
    SLOT_OPEN,
    SLOT_LATE
  } slot_state_e;

  // Slot table
  slot_state_e slot_state[SLOTS];
  logic [SLOTS-1:0] slot_client;
  logic [TAG_W-1:0] slot_tag[SLOTS];
  logic [RUN_W-1:0] slot_beat[SLOTS];
  logic [BURST_LEN_W-1:0] slot_len[SLOTS];
  logic [COUNT_W-1:0] slot_count[SLOTS];
  logic [TIMER_W-1:0] slot_timer[SLOTS];
  logic [SLOTS-1:0] slot_armed;
  logic [SLOTS-1:0] slot_drain;
  logic [BURST_LEN_W-1:0] slot_drain_from[SLOTS];

  logic [SLOTS-1:0] free_slots;
  logic [SLOTS-1:0] late_slots;
  logic [SLOTS-1:0] expired_slots;
  logic [SLOT_ID_W-1:0] free_pick;
  logic [SLOT_ID_W-1:0] expired_pick;
  logic [SLOT_ID_W-1:0] drain_pick;
  logic all_late;
  logic ar_load;

  // Registered R beat
  logic r1_valid;
  logic [AXI_ID_W-1:0] r1_id;
  logic [DATA_W-1:0] r1_data;
  logic r1_error;
  logic [SLOT_ID_W-1:0] r_slot;
  logic r_in_range;
  logic r_accept;
  logic r_deliver;
  logic r_final;

  // Error drain for timed-out slots and refused bursts. A timed-out slot stays
  // quarantined until its drain has finished, so its number never names two bursts.
  logic drain_active;
  logic drain_client;
  logic [TAG_W-1:0] drain_tag;
  logic [RUN_W-1:0] drain_beat;
  logic [COUNT_W-1:0] drain_left;
  logic [SLOT_ID_W:0] drain_slot;
  logic drain_emit;
  logic drain_done;
  logic drain_load_slot;
  logic drain_load_refused;

  function automatic logic [SLOT_ID_W-1:0] lowest(input logic [SLOTS-1:0] bits);
    lowest = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (bits[i]) lowest = SLOT_ID_W'(i);
    end
  endfunction

  // Decode the R beat against the slot table
  assign r_slot = r1_id[SLOT_ID_W-1:0];

  // Check the ID against the slot count when the ID field is wider
  if (SLOTS < 2 ** AXI_ID_W) begin : g_id_range
    assign r_in_range = r1_id < AXI_ID_W'(SLOTS);
  end else begin : g_id_full
    assign r_in_range = 1'b1;
  end
  assign r_accept = r1_valid && r_in_range &&
      (slot_state[r_slot] == SLOT_OPEN || slot_state[r_slot] == SLOT_LATE) &&
      slot_count[r_slot] <= COUNT_W'(slot_len[r_slot]);
  assign r_deliver = r_accept && slot_state[r_slot] == SLOT_OPEN;
  assign r_final = r_accept && slot_count[r_slot] == COUNT_W'(slot_len[r_slot]);

  // Collect slot conditions
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      free_slots[s] = slot_state[s] == SLOT_FREE;
      late_slots[s] = slot_state[s] == SLOT_LATE;
      expired_slots[s] = timeout != '0 && slot_armed[s] && slot_state[s] == SLOT_OPEN &&
          slot_timer[s] == '0 &&
          !(r1_valid && r_in_range && r_slot == SLOT_ID_W'(s));
    end
  end

  assign free_pick = lowest(free_slots);
  assign expired_pick = lowest(expired_slots);
  assign drain_pick = lowest(slot_drain);
  assign all_late = &late_slots;

  // Take a burst into a free slot, or refuse it with every slot quarantined
  assign ar_load = burst_valid && |free_slots && (!ar_valid || ar_ready);
  assign drain_load_slot = !drain_active && |slot_drain;
  assign drain_load_refused = !drain_active && !(|slot_drain) && burst_valid && all_late;
  assign burst_ready = ar_load || drain_load_refused;

  // Read address register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
    end else if (ar_load) begin
      ar_valid <= 1'b1;
    end else if (ar_ready) begin
      ar_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_id   <= free_pick;
      ar_addr <= burst_addr;
      ar_len  <= burst_len;
    end
  end

  // Update slot states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) slot_state[s] <= SLOT_FREE;
      slot_drain <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (ar_load && free_pick == SLOT_ID_W'(s)) slot_state[s] <= SLOT_RESERVED;
        if (ar_valid && ar_ready && ar_id == SLOT_ID_W'(s)) slot_state[s] <= SLOT_OPEN;
        if (r_deliver && r_final && r_slot == SLOT_ID_W'(s)) slot_state[s] <= SLOT_FREE;
        if (expired_slots[s] && expired_pick == SLOT_ID_W'(s)) begin
          slot_state[s] <= SLOT_LATE;
          slot_drain[s] <= 1'b1;
        end
        if (drain_done && drain_slot == {1'b0, SLOT_ID_W'(s)}) slot_drain[s] <= 1'b0;
        if (slot_state[s] == SLOT_LATE && !slot_drain[s] &&
            slot_count[s] > COUNT_W'(slot_len[s])) begin
          slot_state[s] <= SLOT_FREE;
        end
      end
    end
  end

  // Update slot contents
  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (ar_load && free_pick == SLOT_ID_W'(s)) begin
        slot_client[s] <= burst_client;
        slot_tag[s] <= burst_tag;
        slot_beat[s] <= burst_beat;
        slot_len[s] <= burst_len;
        slot_count[s] <= '0;
      end else if (r_accept && r_slot == SLOT_ID_W'(s)) begin
        slot_count[s] <= slot_count[s] + 1'b1;
      end

      if (ar_valid && ar_ready && ar_id == SLOT_ID_W'(s)) begin
        slot_timer[s] <= timeout;
        slot_armed[s] <= timeout != '0;
      end else if (slot_timer[s] != '0) begin
        slot_timer[s] <= slot_timer[s] - 1'b1;
      end

      if (expired_slots[s] && expired_pick == SLOT_ID_W'(s)) begin
        slot_drain_from[s] <= BURST_LEN_W'(slot_count[s]);
      end
    end
  end

  // Accept responses from the first cycle after reset
  assign r_ready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
    end else begin
      r1_valid <= r_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid) begin
      r1_id <= r_id;
      r1_data <= r_data;
      r1_error <= r_resp != 2'b00;
    end
  end

  // Walk the error drain when its client has no R beat
  assign drain_emit = drain_active && !(r_deliver && slot_client[r_slot] == drain_client);
  assign drain_done = drain_emit && drain_left == COUNT_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_active <= 1'b0;
    end else if (drain_load_slot || drain_load_refused) begin
      drain_active <= 1'b1;
    end else if (drain_done) begin
      drain_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_load_slot) begin
      drain_client <= slot_client[drain_pick];
      drain_tag <= slot_tag[drain_pick];
      drain_beat <= slot_beat[drain_pick] + RUN_W'(slot_drain_from[drain_pick]);
      drain_left <= COUNT_W'(slot_len[drain_pick]) + 1'b1 - COUNT_W'(slot_drain_from[drain_pick]);
      drain_slot <= {1'b0, drain_pick};
    end else if (drain_load_refused) begin
      drain_client <= burst_client;
      drain_tag <= burst_tag;
      drain_beat <= burst_beat;
      drain_left <= COUNT_W'(burst_len) + 1'b1;
      drain_slot <= NO_SLOT;
    end else if (drain_emit) begin
      drain_beat <= drain_beat + 1'b1;
      drain_left <= drain_left - 1'b1;
    end
  end

  // Deliver beats, R data first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= '0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        rsp_valid[c] <= (r_deliver && slot_client[r_slot] == 1'(c)) ||
            (drain_emit && drain_client == 1'(c));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (r_deliver && slot_client[r_slot] == 1'(c)) begin
        rsp_tag[c]   <= slot_tag[r_slot];
        rsp_beat[c]  <= slot_beat[r_slot] + RUN_W'(slot_count[r_slot]);
        rsp_data[c]  <= r1_error ? '0 : r1_data;
        rsp_error[c] <= r1_error;
        rsp_slot[c]  <= {1'b0, r_slot};
      end else if (drain_emit && drain_client == 1'(c)) begin
        rsp_tag[c]   <= drain_tag;
        rsp_beat[c]  <= drain_beat;
        rsp_data[c]  <= '0;
        rsp_error[c] <= 1'b1;
        rsp_slot[c]  <= drain_slot;
      end
    end
  end

  // Report status and events
  assign idle = &free_slots && !drain_active && !ar_valid && !r1_valid;
  assign rresp_event = r_deliver && r1_error;
  assign stray_event = r1_valid && !r_accept;
  assign timeout_event = |expired_slots;
  assign quarantine_event = drain_load_refused;

endmodule
