// Read tracker proof harness

module chl_mem_rd_formal
  import chl_pkg::*;
#(
    localparam int SLOTS   = 4,
    localparam int DATA_W  = 8,
    localparam int TIMER_W = 2,
    localparam int LEN_W   = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [TIMER_W-1:0] timeout,
    input logic burst_valid,
    input logic [LEN_W-1:0] burst_len,
    input logic burst_client,
    input logic ar_ready,
    input logic r_valid,
    input logic [AXI_ID_W-1:0] r_id,
    input logic [1:0] r_resp
);

  localparam int ID_W = 2;
  localparam int COUNT_W = LEN_W + 1;
  localparam int CLIENTS = 2;
  localparam int BEATS = 1 << LEN_W;

  logic burst_ready;
  logic [DATA_W-1:0] r_data;
  logic ar_valid;
  logic [ID_W-1:0] ar_id;
  logic [AXI_ADDR_W-1:0] ar_addr;
  logic [LEN_W-1:0] ar_len;
  logic r_ready;
  logic [CLIENTS-1:0] rsp_valid;
  logic [CLIENTS-1:0][TAG_W-1:0] rsp_tag;
  logic [CLIENTS-1:0][RUN_W-1:0] rsp_beat;
  logic [CLIENTS-1:0][DATA_W-1:0] rsp_data;
  logic [CLIENTS-1:0] rsp_error;
  logic [CLIENTS-1:0][ID_W:0] rsp_slot;
  logic idle;
  logic rresp_event;
  logic stray_event;
  logic timeout_event;
  logic quarantine_event;

  chl_mem_rd #(
      .SLOTS  (SLOTS),
      .DATA_W (DATA_W),
      .TIMER_W(TIMER_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .timeout(timeout),
      .burst_valid(burst_valid),
      .burst_ready(burst_ready),
      .burst_addr('0),
      .burst_len(burst_len),
      .burst_beat('0),
      .burst_tag('0),
      .burst_client(burst_client),
      .ar_valid(ar_valid),
      .ar_ready(ar_ready),
      .ar_id(ar_id),
      .ar_addr(ar_addr),
      .ar_len(ar_len),
      .r_valid(r_valid),
      .r_ready(r_ready),
      .r_id(r_id),
      .r_data(r_data),
      .r_resp(r_resp),
      .rsp_valid(rsp_valid),
      .rsp_tag(rsp_tag),
      .rsp_beat(rsp_beat),
      .rsp_data(rsp_data),
      .rsp_error(rsp_error),
      .rsp_slot(rsp_slot),
      .idle(idle),
      .rresp_event(rresp_event),
      .stray_event(stray_event),
      .timeout_event(timeout_event),
      .quarantine_event(quarantine_event)
  );

  // Bus view of each slot: open from AR until all its beats arrived
  logic started = 1'b0;
  logic never_timed = 1'b1;
  logic [TIMER_W-1:0] timeout_held;
  logic [SLOTS-1:0] open_bus;
  logic [SLOTS-1:0] used;
  logic [COUNT_W-1:0] need[SLOTS];
  logic [COUNT_W-1:0] accepted[SLOTS];
  logic [BEATS-1:0] delivered[SLOTS];

  // Last accepted beats, followed to their delivery
  logic [2:0] follow_valid;
  logic [ID_W-1:0] follow_slot[3];
  logic [LEN_W-1:0] follow_pos[3];

  logic r_bus;
  logic [ID_W-1:0] r_slot;

  assign r_slot = r_id[ID_W-1:0];
  assign r_bus  = r_valid && r_ready && r_id < AXI_ID_W'(SLOTS) && open_bus[r_slot];

  function automatic logic [DATA_W-1:0] beat_data(input logic [ID_W-1:0] slot,
                                                  input logic [LEN_W-1:0] pos);
    return {2'b10, slot, pos, 1'b0};
  endfunction

  function automatic logic [BEATS-1:0] all_beats(input logic [COUNT_W-1:0] count);
    return (BEATS'(1) << count) - 1'b1;
  endfunction

  // Give each beat of an open burst data that names its slot and position
  assign r_data = r_bus ? beat_data(r_slot, accepted[r_slot][LEN_W-1:0]) : '0;

  // Reset in the first cycle only, and a fixed timeout. A slave cannot answer a
  // burst in the cycle of its own AR handshake.
  always_comb begin
    assume (rst_n == started);
    if (started) assume (timeout == timeout_held);
    assume (!(r_valid && ar_valid && ar_ready && r_id == AXI_ID_W'(ar_id)));
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
    timeout_held <= timeout;
    if (rst_n && timeout != '0) never_timed <= 1'b0;
  end

  // Follow bursts on the bus and deliveries at the clients
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_bus <= '0;
      used <= '0;
      follow_valid <= '0;
    end else begin
      if (ar_valid && ar_ready) begin
        open_bus[ar_id] <= 1'b1;
        used[ar_id] <= 1'b1;
        need[ar_id] <= COUNT_W'(ar_len) + 1'b1;
        accepted[ar_id] <= '0;
        delivered[ar_id] <= '0;
      end
      if (r_bus) begin
        accepted[r_slot] <= accepted[r_slot] + 1'b1;
        if (accepted[r_slot] + 1'b1 == need[r_slot]) open_bus[r_slot] <= 1'b0;
      end
      for (int c = 0; c < CLIENTS; c++) begin
        if (rsp_valid[c] && !rsp_slot[c][ID_W]) begin
          delivered[rsp_slot[c][ID_W-1:0]][rsp_beat[c][LEN_W-1:0]] <= 1'b1;
        end
      end
      follow_valid   <= {follow_valid[1:0], r_bus};
      follow_slot[0] <= r_slot;
      follow_pos[0]  <= accepted[r_slot][LEN_W-1:0];
      follow_slot[1] <= follow_slot[0];
      follow_pos[1]  <= follow_pos[0];
      follow_slot[2] <= follow_slot[1];
      follow_pos[2]  <= follow_pos[1];
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // A slot is reused only after every beat of its burst was delivered
      if (ar_valid && ar_ready && used[ar_id]) begin
        assert (delivered[ar_id] == all_beats(need[ar_id]));
      end

      for (int c = 0; c < CLIENTS; c++) begin
        if (rsp_valid[c] && !rsp_slot[c][ID_W]) begin
          // Within the burst, and each position once
          assert (used[rsp_slot[c][ID_W-1:0]]);
          assert (rsp_beat[c] < RUN_W'(need[rsp_slot[c][ID_W-1:0]]));
          assert (!delivered[rsp_slot[c][ID_W-1:0]][rsp_beat[c][LEN_W-1:0]]);

          // Good data only from a beat that arrived, at its own position
          if (rsp_error[c]) begin
            assert (rsp_data[c] == '0);
          end else begin
            assert (rsp_data[c] == beat_data(rsp_slot[c][ID_W-1:0], rsp_beat[c][LEN_W-1:0]));
            assert (COUNT_W'(rsp_beat[c]) < accepted[rsp_slot[c][ID_W-1:0]]);
          end
        end
      end

      // Two clients never get the same slot at once
      if (rsp_valid[0] && rsp_valid[1] && !rsp_slot[0][ID_W]) begin
        assert (rsp_slot[0] != rsp_slot[1]);
      end

      // Without timeouts every accepted beat has been delivered three cycles later
      if (never_timed && follow_valid[2]) begin
        assert (delivered[follow_slot[2]][follow_pos[2]]);
      end
    end
  end

endmodule
