// Write tracker proof harness

module chl_mem_wr_formal
  import chl_pkg::*;
#(
    localparam int SLOTS = 2,
    localparam int DATA_W = 8,
    localparam int TIMER_W = 2,
    localparam int CLIENTS = 3,
    localparam int CLIENT_W = 2,
    localparam int LEN_W = $clog2(AXI_MAX_BURST),
    localparam int SLOT_ID_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,
    input logic [TIMER_W-1:0] timeout,
    input logic burst_valid,
    input logic [AXI_ADDR_W-1:0] burst_addr,
    input logic [LEN_W-1:0] burst_len,
    input logic [CLIENT_W-1:0] burst_client,
    input logic burst_last,
    input logic [DATA_W/8-1:0] burst_strobe,
    input logic data_valid,
    input logic aw_ready,
    input logic w_ready,
    input logic b_valid,
    input logic [AXI_ID_W-1:0] b_id,
    input logic [1:0] b_resp
);

  localparam int COUNT_W = LEN_W + 1;
  localparam int ENTRIES = 8;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int AGE_W = 5;

  // Acknowledgement within this many cycles of the timeout, or of a refused burst's last beat
  localparam int ACK_WAIT = 2 * SLOTS + 4;

  logic burst_ready;
  logic run_done;
  logic data_ready;
  logic aw_valid;
  logic [SLOT_ID_W-1:0] aw_id;
  logic [AXI_ADDR_W-1:0] aw_addr;
  logic [LEN_W-1:0] aw_len;
  logic w_valid;
  logic [DATA_W-1:0] w_data;
  logic [DATA_W/8-1:0] w_strb;
  logic w_last;
  logic b_ready;
  logic [CLIENTS-1:0] ack_valid;
  logic [CLIENTS-1:0][TAG_W-1:0] ack_tag;
  logic [CLIENTS-1:0][LEN_W:0] ack_beats;
  logic [CLIENTS-1:0] ack_error;
  logic idle;
  logic bresp_event;
  logic stray_event;
  logic timeout_event;
  logic quarantine_event;

  // Bursts are tagged with their number and data beats carry theirs
  logic [TAG_W-1:0] burst_count;
  logic [DATA_W-1:0] beat_count;

  chl_mem_wr #(
      .SLOTS  (SLOTS),
      .DATA_W (DATA_W),
      .TIMER_W(TIMER_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .timeout(timeout),
      .burst_valid(burst_valid),
      .burst_ready(burst_ready),
      .burst_addr(burst_addr),
      .burst_len(burst_len),
      .burst_tag(burst_count),
      .burst_client(burst_client),
      .burst_last(burst_last),
      .burst_strobe(burst_strobe),
      .run_done(run_done),
      .data_valid(data_valid),
      .data_ready(data_ready),
      .data(beat_count),
      .aw_valid(aw_valid),
      .aw_ready(aw_ready),
      .aw_id(aw_id),
      .aw_addr(aw_addr),
      .aw_len(aw_len),
      .w_valid(w_valid),
      .w_ready(w_ready),
      .w_data(w_data),
      .w_strb(w_strb),
      .w_last(w_last),
      .b_valid(b_valid),
      .b_ready(b_ready),
      .b_id(b_id),
      .b_resp(b_resp),
      .ack_valid(ack_valid),
      .ack_tag(ack_tag),
      .ack_beats(ack_beats),
      .ack_error(ack_error),
      .idle(idle),
      .bresp_event(bresp_event),
      .stray_event(stray_event),
      .timeout_event(timeout_event),
      .quarantine_event(quarantine_event)
  );

  logic started = 1'b0;
  logic never_timed = 1'b1;
  logic [TIMER_W-1:0] timeout_held;

  // Bursts by number: owed an acknowledgement, and what they carry
  logic [ENTRIES-1:0] owed;
  logic [ENTRIES-1:0] refused;
  logic [ENTRIES-1:0] answered;
  logic [ENTRIES-1:0] answer_error;
  logic [TAG_W-1:0] entry_tag[ENTRIES];
  logic [CLIENT_W-1:0] entry_client[ENTRIES];
  logic [AXI_ADDR_W-1:0] entry_addr[ENTRIES];
  logic [LEN_W-1:0] entry_len[ENTRIES];
  logic [DATA_W-1:0] entry_first[ENTRIES];
  logic [DATA_W/8-1:0] entry_strobe[ENTRIES];
  logic [SLOT_ID_W-1:0] entry_slot[ENTRIES];

  // Accepted bursts in order, and how far AW and W have gone through them
  logic [ENTRY_W-1:0] issue[ENTRIES];
  logic [ENTRY_W:0] issue_count;
  logic [ENTRY_W:0] aw_count;
  logic [ENTRY_W:0] w_count;
  logic [ENTRY_W-1:0] aw_next;
  logic [ENTRY_W-1:0] w_next;
  logic [LEN_W-1:0] w_beat;
  logic [DATA_W-1:0] staged_beats;
  logic [ENTRY_W-1:0] staging_entry;
  logic staging;

  // Bus view of each ID
  logic [SLOTS-1:0] bus_open;
  logic [SLOTS-1:0] bus_written;
  logic [ENTRY_W-1:0] bus_entry[SLOTS];
  logic [AGE_W-1:0] bus_age[SLOTS];

  // Refused burst waiting for its acknowledgement
  logic refused_wait;
  logic [ENTRY_W-1:0] refused_entry;
  logic [AGE_W-1:0] refused_age;

  // Answered bursts followed to their acknowledgement
  logic [2:0] follow_valid;
  logic [ENTRY_W-1:0] follow_entry[3];

  logic accept;
  logic [ENTRY_W-1:0] accept_entry;
  logic beat_in;
  logic b_slot_open;
  logic [SLOT_ID_W-1:0] b_slot;
  logic [ENTRY_W-1:0] aw_entry;
  logic [ENTRY_W-1:0] w_entry;
  logic [ENTRIES-1:0] acked;

  assign accept = burst_valid && burst_ready;
  assign accept_entry = burst_count[ENTRY_W-1:0];
  assign beat_in = data_valid && data_ready;
  assign b_slot = b_id[SLOT_ID_W-1:0];
  assign b_slot_open = b_valid && b_id < AXI_ID_W'(SLOTS) && bus_open[b_slot];
  assign aw_next = ENTRY_W'(aw_count);
  assign w_next = ENTRY_W'(w_count);
  assign aw_entry = issue[aw_next];
  assign w_entry = issue[w_next];

  always_comb begin
    acked = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (ack_valid[c]) acked[ack_tag[c][ENTRY_W-1:0]] = 1'b1;
    end
  end

  // Reset in the first cycle only, a fixed timeout, and three clients. A slave answers
  // a burst only after its last W beat, never in the cycle of its AW handshake, and
  // can send a stray response on any other ID.
  always_comb begin
    assume (rst_n == started);
    if (started) assume (timeout == timeout_held);
    assume (burst_client < CLIENT_W'(CLIENTS));
    if (b_slot_open) assume (bus_written[b_slot]);
    assume (!(b_valid && aw_valid && aw_ready && b_id == AXI_ID_W'(aw_id)));
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
    timeout_held <= timeout;
    if (rst_n && timeout != '0) never_timed <= 1'b0;
  end

  // Number bursts and beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_count <= '0;
      beat_count  <= '0;
    end else begin
      if (accept) burst_count <= burst_count + 1'b1;
      if (beat_in) beat_count <= beat_count + 1'b1;
    end
  end

  // Follow bursts from acceptance to acknowledgement
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
      issue_count <= '0;
      aw_count <= '0;
      w_count <= '0;
      w_beat <= '0;
      staging <= 1'b0;
      bus_open <= '0;
      bus_written <= '0;
      refused_wait <= 1'b0;
      follow_valid <= '0;
    end else begin
      if (accept) begin
        refused[accept_entry] <= quarantine_event;
        answered[accept_entry] <= 1'b0;
        entry_tag[accept_entry] <= burst_count;
        entry_client[accept_entry] <= burst_client;
        entry_addr[accept_entry] <= burst_addr;
        entry_len[accept_entry] <= burst_len;
        entry_first[accept_entry] <= beat_count;
        entry_strobe[accept_entry] <= burst_strobe;
        staging <= 1'b1;
        staging_entry <= accept_entry;
        staged_beats <= '0;
      end

      // Queue a burst for AW once its data is staged
      if (staging && beat_in) begin
        staged_beats <= staged_beats + 1'b1;
        if (staged_beats == DATA_W'(entry_len[staging_entry])) begin
          staging <= 1'b0;
          if (refused[staging_entry]) begin
            refused_wait  <= 1'b1;
            refused_entry <= staging_entry;
            refused_age   <= '0;
          end else begin
            issue[ENTRY_W'(issue_count)] <= staging_entry;
            issue_count <= issue_count + 1'b1;
          end
        end
      end

      if (aw_valid && aw_ready) begin
        aw_count <= aw_count + 1'b1;
        entry_slot[aw_entry] <= aw_id;
        bus_open[aw_id] <= 1'b1;
        bus_written[aw_id] <= 1'b0;
        bus_entry[aw_id] <= aw_entry;
        bus_age[aw_id] <= '0;
      end

      if (w_valid && w_ready) begin
        w_beat <= w_beat + 1'b1;
        if (w_last) begin
          w_beat <= '0;
          w_count <= w_count + 1'b1;
          bus_written[entry_slot[w_entry]] <= 1'b1;
        end
      end

      for (int s = 0; s < SLOTS; s++) begin
        if (bus_open[s] && bus_age[s] != '1) bus_age[s] <= bus_age[s] + 1'b1;
      end

      if (b_slot_open) begin
        bus_open[b_slot] <= 1'b0;
        answered[bus_entry[b_slot]] <= 1'b1;
        answer_error[bus_entry[b_slot]] <= b_resp != 2'b00;
      end
      follow_valid <= {follow_valid[1:0], b_slot_open && owed[bus_entry[b_slot]]};
      follow_entry[0] <= bus_entry[b_slot];
      follow_entry[1] <= follow_entry[0];
      follow_entry[2] <= follow_entry[1];

      if (refused_wait && refused_age != '1) refused_age <= refused_age + 1'b1;

      owed <= (owed & ~acked) | (accept ? ENTRIES'(1) << accept_entry : '0);
      if (refused_wait && !owed[refused_entry]) refused_wait <= 1'b0;
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // Burst numbers never alias within the followed window
      if (accept) assert (!owed[accept_entry]);

      // AW carries the accepted burst in order, with its data staged and its ID free
      if (aw_valid) begin
        assert (aw_count < issue_count);
        assert (aw_addr == entry_addr[aw_entry]);
        assert (aw_len == entry_len[aw_entry]);
        assert (!refused[aw_entry]);
      end
      if (aw_valid && aw_ready) assert (!bus_open[aw_id]);

      // W beats follow AW order, each beat once, with WLAST on the burst's last
      if (w_valid) begin
        assert (w_count < aw_count);
        assert (w_data == entry_first[w_entry] + DATA_W'(w_beat));
        assert (w_strb == entry_strobe[w_entry]);
        assert (w_last == (w_beat == entry_len[w_entry]));
      end

      // Each acknowledgement answers an owed burst of that client, once
      for (int c = 0; c < CLIENTS; c++) begin
        if (ack_valid[c]) begin
          assert (owed[ack_tag[c][ENTRY_W-1:0]]);
          assert (ack_tag[c] == entry_tag[ack_tag[c][ENTRY_W-1:0]]);
          assert (entry_client[ack_tag[c][ENTRY_W-1:0]] == CLIENT_W'(c));
          assert (ack_beats[c] == COUNT_W'(entry_len[ack_tag[c][ENTRY_W-1:0]]) + 1'b1);
          if (refused[ack_tag[c][ENTRY_W-1:0]]) assert (ack_error[c]);
          if (never_timed && !refused[ack_tag[c][ENTRY_W-1:0]]) begin
            assert (answered[ack_tag[c][ENTRY_W-1:0]]);
            assert (ack_error[c] == answer_error[ack_tag[c][ENTRY_W-1:0]]);
          end
          if (!answered[ack_tag[c][ENTRY_W-1:0]]) assert (ack_error[c]);
        end
      end
      if (ack_valid[0] && ack_valid[1]) assert (ack_tag[0] != ack_tag[1]);
      if (ack_valid[0] && ack_valid[2]) assert (ack_tag[0] != ack_tag[2]);
      if (ack_valid[1] && ack_valid[2]) assert (ack_tag[1] != ack_tag[2]);

      // Without timeouts a response is acknowledged two cycles later
      if (never_timed && follow_valid[2]) assert (!owed[follow_entry[2]]);

      // With a timeout, a burst is acknowledged soon after it runs out
      for (int s = 0; s < SLOTS; s++) begin
        if (timeout_held != '0 && bus_open[s] && int'(bus_age[s]) > int'(timeout_held) + ACK_WAIT) begin
          assert (!owed[bus_entry[s]]);
        end
      end

      // A refused burst is acknowledged soon after its last beat
      if (refused_wait) assert (int'(refused_age) <= ACK_WAIT);

      // Idle only with every burst written and acknowledged
      if (idle) begin
        assert ((owed & ~acked) == '0);
        assert (!staging);
        assert (w_count == issue_count);
      end
    end
  end

endmodule
