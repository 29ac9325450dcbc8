// Memory engine write tracker

module chl_mem_wr
  import chl_pkg::*;
#(
    parameter int SLOTS = WR_SLOTS,
    parameter int DATA_W = AXI_DATA_W,
    parameter int TIMER_W = 24,
    parameter int CLIENTS = 3,
    localparam int CLIENT_W = $clog2(CLIENTS),
    localparam int STRB_W = DATA_W / 8,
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
    input logic [TAG_W-1:0] burst_tag,
    input logic [CLIENT_W-1:0] burst_client,
    input logic burst_last,
    input logic [STRB_W-1:0] burst_strobe,
    output logic run_done,

    // Data beats of the active run
    input logic data_valid,
    output logic data_ready,
    input logic [DATA_W-1:0] data,

    // Write address
    output logic aw_valid,
    input logic aw_ready,
    output logic [SLOT_ID_W-1:0] aw_id,
    output logic [AXI_ADDR_W-1:0] aw_addr,
    output logic [BURST_LEN_W-1:0] aw_len,

    // Write data
    output logic w_valid,
    input logic w_ready,
    output logic [DATA_W-1:0] w_data,
    output logic [STRB_W-1:0] w_strb,
    output logic w_last,

    // Write response
    input logic b_valid,
    output logic b_ready,
    input logic [AXI_ID_W-1:0] b_id,
    input logic [1:0] b_resp,

    // Acknowledgements per client
    output logic [CLIENTS-1:0] ack_valid,
    output logic [CLIENTS-1:0][TAG_W-1:0] ack_tag,
    output logic [CLIENTS-1:0][BURST_LEN_W:0] ack_beats,
    output logic [CLIENTS-1:0] ack_error,

    output logic idle,
    output logic bresp_event,
    output logic stray_event,
    output logic timeout_event,
    output logic quarantine_event
);

  localparam int COUNT_W = BURST_LEN_W + 1;
  localparam int BUFFER_DEPTH = SLOTS * AXI_MAX_BURST;
  localparam int BUFFER_ADDR_W = $clog2(BUFFER_DEPTH);
  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int ORDER_COUNT_W = $clog2(SLOTS + 1);
  localparam int OUT_W = 1 + STRB_W + DATA_W;

  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_STAGING,
    SLOT_STAGED,
    SLOT_OPEN,
    SLOT_LATE
  } slot_state_e;

  // Slot table
  slot_state_e slot_state[SLOTS];
  logic [CLIENT_W-1:0] slot_client[SLOTS];
  logic [TAG_W-1:0] slot_tag[SLOTS];
  logic [AXI_ADDR_W-1:0] slot_addr[SLOTS];
  logic [STRB_W-1:0] slot_strobe[SLOTS];
  logic [BURST_LEN_W-1:0] slot_len[SLOTS];
  logic [TIMER_W-1:0] slot_timer[SLOTS];
  logic [SLOTS-1:0] slot_armed;
  logic [SLOTS-1:0] slot_ack;
  logic [SLOTS-1:0] slot_late_done;

  logic [SLOTS-1:0] free_slots;
  logic [SLOTS-1:0] late_slots;
  logic [SLOTS-1:0] expired_slots;
  logic [SLOT_ID_W-1:0] free_pick;
  logic [SLOT_ID_W-1:0] expired_pick;
  logic [SLOT_ID_W-1:0] ack_pick;

  // Staging of the current burst
  logic stage_active;
  logic stage_discard;
  logic [SLOT_ID_W-1:0] stage_slot;
  logic [BURST_LEN_W-1:0] stage_beat;
  logic [BURST_LEN_W-1:0] stage_len;
  logic [TAG_W-1:0] stage_tag;
  logic [CLIENT_W-1:0] stage_client;
  logic stage_last;
  logic stage_load;
  logic stage_write;
  logic stage_done;

  // Burst refused with every slot quarantined
  logic refused_pending;
  logic [TAG_W-1:0] refused_tag;
  logic [BURST_LEN_W-1:0] refused_len;
  logic [CLIENT_W-1:0] refused_client;

  // AW queue and W order
  logic [SLOT_ID_W-1:0] aw_queue_head;
  logic aw_queue_empty;
  logic aw_load;
  logic [SLOT_ID_W-1:0] order_head;
  logic order_empty;
  logic order_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // Queue levels are watched by the bound checker.
  logic [ORDER_COUNT_W-1:0] aw_queue_count;
  logic [ORDER_COUNT_W-1:0] order_count;
  logic aw_queue_full;
  logic order_full;
  logic out_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // W beat readout
  logic [BURST_LEN_W-1:0] read_beat;
  logic read_issue;
  logic read_last;
  logic read_pending;
  logic read_pending_last;
  logic [STRB_W-1:0] read_pending_strobe;
  logic [DATA_W-1:0] buffer_data;
  logic out_empty;
  logic [OUT_COUNT_W-1:0] out_count;
  logic [OUT_W-1:0] out_head;

  // Registered B response
  logic b1_valid;
  logic [AXI_ID_W-1:0] b1_id;
  logic b1_error;
  logic [SLOT_ID_W-1:0] b_slot;
  logic b_in_range;
  logic b_open;
  logic b_late;
  logic [CLIENT_W-1:0] b_client;
  logic [CLIENT_W-1:0] pending_client;
  logic timeout_ack_go;
  logic refused_ack_go;

  function automatic logic [SLOT_ID_W-1:0] lowest(input logic [SLOTS-1:0] bits);
    lowest = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (bits[i]) lowest = SLOT_ID_W'(i);
    end
  endfunction

  // Decode the B response against the slot table
  assign b_slot = b1_id[SLOT_ID_W-1:0];

  // Check the ID against the slot count when the ID field is wider
  if (SLOTS < 2 ** AXI_ID_W) begin : g_id_range
    assign b_in_range = b1_id < AXI_ID_W'(SLOTS);
  end else begin : g_id_full
    assign b_in_range = 1'b1;
  end
  assign b_open = b1_valid && b_in_range && slot_state[b_slot] == SLOT_OPEN;
  assign b_late = b1_valid && b_in_range && slot_state[b_slot] == SLOT_LATE &&
      !slot_late_done[b_slot];
  assign b_client = slot_client[b_slot];

  // Collect slot conditions
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      free_slots[s] = slot_state[s] == SLOT_FREE;
      late_slots[s] = slot_state[s] == SLOT_LATE;
      expired_slots[s] = timeout != '0 && slot_armed[s] && slot_state[s] == SLOT_OPEN &&
          slot_timer[s] == '0 &&
          !(b1_valid && b_in_range && b_slot == SLOT_ID_W'(s));
    end
  end

  assign free_pick = lowest(free_slots);
  assign expired_pick = lowest(expired_slots);
  assign ack_pick = lowest(slot_ack);

  // Stage a burst into a free slot, or swallow it with every slot quarantined
  assign burst_ready = !stage_active && (|free_slots || (&late_slots && !refused_pending));
  assign stage_load = burst_valid && burst_ready;
  assign data_ready = stage_active;
  assign stage_write = data_valid && stage_active && !stage_discard;
  assign stage_done = data_valid && stage_active && stage_beat == stage_len;
  assign run_done = stage_done && stage_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_active <= 1'b0;
    end else if (stage_load) begin
      stage_active <= 1'b1;
    end else if (stage_done) begin
      stage_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_load) begin
      stage_discard <= !(|free_slots);
      stage_slot <= free_pick;
      stage_beat <= '0;
      stage_len <= burst_len;
      stage_tag <= burst_tag;
      stage_client <= burst_client;
      stage_last <= burst_last;
    end else if (data_valid && stage_active) begin
      stage_beat <= stage_beat + 1'b1;
    end
  end

  // Hold the refused burst until its failed acknowledgement is sent
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refused_pending <= 1'b0;
    end else if (stage_done && stage_discard) begin
      refused_pending <= 1'b1;
    end else if (refused_ack_go) begin
      refused_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_done && stage_discard) begin
      refused_tag <= stage_tag;
      refused_len <= stage_len;
      refused_client <= stage_client;
    end
  end

  // W staging buffer, one 8-beat region per slot
  chl_ram_1w1r #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(DATA_W)
  ) u_buffer (
      .clk(clk),
      .wr_en(stage_write),
      .wr_addr(BUFFER_ADDR_W'({stage_slot, stage_beat})),
      .wr_data(data),
      .rd_en(read_issue),
      .rd_addr(BUFFER_ADDR_W'({order_head, read_beat})),
      .rd_data(buffer_data)
  );

  // Queue staged bursts for AW
  chl_mem_fifo #(
      .DEPTH(SLOTS),
      .WIDTH(SLOT_ID_W)
  ) u_aw_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(stage_done && !stage_discard),
      .push_data(stage_slot),
      .pop(aw_load),
      .head(aw_queue_head),
      .empty(aw_queue_empty),
      .full(aw_queue_full),
      .count(aw_queue_count)
  );

  assign aw_load = !aw_queue_empty && (!aw_valid || aw_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
    end else if (aw_load) begin
      aw_valid <= 1'b1;
    end else if (aw_ready) begin
      aw_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      aw_id   <= aw_queue_head;
      aw_addr <= slot_addr[aw_queue_head];
      aw_len  <= slot_len[aw_queue_head];
    end
  end

  // Keep W beats in AW order
  chl_mem_fifo #(
      .DEPTH(SLOTS),
      .WIDTH(SLOT_ID_W)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .push(aw_valid && aw_ready),
      .push_data(aw_id),
      .pop(order_pop),
      .head(order_head),
      .empty(order_empty),
      .full(order_full),
      .count(order_count)
  );

  // Read W beats ahead while the output queue has room
  assign read_issue = !order_empty &&
      (out_count + OUT_COUNT_W'(read_pending)) < OUT_COUNT_W'(OUT_DEPTH);
  assign read_last = read_beat == slot_len[order_head];
  assign order_pop = read_issue && read_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_beat <= '0;
      read_pending <= 1'b0;
    end else begin
      if (read_issue) read_beat <= read_last ? '0 : read_beat + 1'b1;
      read_pending <= read_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_pending_last   <= read_last;
      read_pending_strobe <= slot_strobe[order_head];
    end
  end

  chl_mem_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(OUT_W)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .push(read_pending),
      .push_data({read_pending_last, read_pending_strobe, buffer_data}),
      .pop(w_valid && w_ready),
      .head(out_head),
      .empty(out_empty),
      .full(out_full),
      .count(out_count)
  );

  assign w_valid = !out_empty;
  assign w_data  = out_head[DATA_W-1:0];
  assign w_strb  = w_valid ? out_head[DATA_W+:STRB_W] : '0;
  assign w_last  = out_head[OUT_W-1];

  // Accept responses from the first cycle after reset
  assign b_ready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b1_valid <= 1'b0;
    end else begin
      b1_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      b1_id <= b_id;
      b1_error <= b_resp != 2'b00;
    end
  end

  // Update slot states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) slot_state[s] <= SLOT_FREE;
      slot_ack <= '0;
      slot_late_done <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (stage_load && |free_slots && free_pick == SLOT_ID_W'(s)) begin
          slot_state[s] <= SLOT_STAGING;
        end
        if (stage_done && !stage_discard && stage_slot == SLOT_ID_W'(s)) begin
          slot_state[s] <= SLOT_STAGED;
        end
        if (aw_valid && aw_ready && aw_id == SLOT_ID_W'(s)) slot_state[s] <= SLOT_OPEN;
        if (b_open && b_slot == SLOT_ID_W'(s)) slot_state[s] <= SLOT_FREE;
        if (b_late && b_slot == SLOT_ID_W'(s)) slot_late_done[s] <= 1'b1;
        if (expired_slots[s] && expired_pick == SLOT_ID_W'(s)) begin
          slot_state[s] <= SLOT_LATE;
          slot_ack[s] <= 1'b1;
          slot_late_done[s] <= 1'b0;
        end
        if (timeout_ack_go && ack_pick == SLOT_ID_W'(s)) slot_ack[s] <= 1'b0;
        if (slot_state[s] == SLOT_LATE && slot_late_done[s] && !slot_ack[s]) begin
          slot_state[s] <= SLOT_FREE;
          slot_late_done[s] <= 1'b0;
        end
      end
    end
  end

  // Update slot contents
  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (stage_load && |free_slots && free_pick == SLOT_ID_W'(s)) begin
        slot_client[s] <= burst_client;
        slot_tag[s] <= burst_tag;
        slot_addr[s] <= burst_addr;
        slot_len[s] <= burst_len;
        slot_strobe[s] <= burst_strobe;
      end

      if (aw_valid && aw_ready && aw_id == SLOT_ID_W'(s)) begin
        slot_timer[s] <= timeout;
        slot_armed[s] <= timeout != '0;
      end else if (slot_timer[s] != '0) begin
        slot_timer[s] <= slot_timer[s] - 1'b1;
      end
    end
  end

  // Send acknowledgements, B responses first
  assign pending_client = slot_client[ack_pick];
  assign timeout_ack_go = |slot_ack && !(b_open && b_client == pending_client);
  assign refused_ack_go = refused_pending && !(b_open && b_client == refused_client) &&
      !(timeout_ack_go && pending_client == refused_client);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_valid <= '0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        ack_valid[c] <= (b_open && b_client == CLIENT_W'(c)) ||
            (timeout_ack_go && pending_client == CLIENT_W'(c)) ||
            (refused_ack_go && refused_client == CLIENT_W'(c));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (b_open && b_client == CLIENT_W'(c)) begin
        ack_tag[c]   <= slot_tag[b_slot];
        ack_beats[c] <= COUNT_W'(slot_len[b_slot]) + 1'b1;
        ack_error[c] <= b1_error;
      end else if (timeout_ack_go && pending_client == CLIENT_W'(c)) begin
        ack_tag[c]   <= slot_tag[ack_pick];
        ack_beats[c] <= COUNT_W'(slot_len[ack_pick]) + 1'b1;
        ack_error[c] <= 1'b1;
      end else if (refused_ack_go && refused_client == CLIENT_W'(c)) begin
        ack_tag[c]   <= refused_tag;
        ack_beats[c] <= COUNT_W'(refused_len) + 1'b1;
        ack_error[c] <= 1'b1;
      end
    end
  end

  // Report status and events
  assign idle = &free_slots && !stage_active && !refused_pending && !aw_valid && order_empty &&
      out_empty && !read_pending && !b1_valid;
  assign bresp_event = b_open && b1_error;
  assign stray_event = b1_valid && !(b_open || b_late);
  assign timeout_event = |expired_slots;
  assign quarantine_event = stage_load && !(|free_slots);

endmodule
