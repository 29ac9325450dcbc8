// Packet stream parser

module chl_ingest_parse
  import chl_pkg::*;
  import chl_ingest_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic [FIELD_W-1:0] beam_id,

    // Packet port
    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic [AXIS_W-1:0] s_axis_tdata,
    input logic s_axis_tlast,

    // Intake stop
    input logic stop_after,
    input logic stop_request,

    // Parsed packet and header errors
    chl_ingest_pkt_if.parser pkt,
    output logic [NUM_EVENTS-1:0] events
);

  localparam int NUM_GROUPS = NUM_CHANNELS / GROUP_CHANNELS;
  localparam int GROUP_BITS = $clog2(NUM_GROUPS);
  localparam int BEAT_COUNT_W = GROUP_BITS + 1;
  localparam int CRC_W = 16;
  localparam logic [CRC_W-1:0] CRC_INIT = 16'hFFFF;
  localparam logic [CRC_W-1:0] CRC_POLY = 16'h1021;
  localparam int HDR1_CRC_BYTES = 6;

  typedef enum logic [1:0] {
    PARSE_HDR0,
    PARSE_HDR1,
    PARSE_PAYLOAD,
    PARSE_DISCARD
  } parse_state_e;

  // CRC-16/CCITT-FALSE, bytes taken from bit 7:0 upward, MSB first
  function automatic logic [CRC_W-1:0] crc_update(
      input logic [CRC_W-1:0] crc_in, input logic [AXIS_W-1:0] data, input int num_bytes);
    logic [CRC_W-1:0] crc;
    crc = crc_in;
    for (int b = 0; b < AXIS_W / 8; b++) begin
      if (b < num_bytes) begin
        for (int i = 7; i >= 0; i--) begin
          if (crc[CRC_W-1] ^ data[8*b+i]) crc = {crc[CRC_W-2:0], 1'b0} ^ CRC_POLY;
          else crc = {crc[CRC_W-2:0], 1'b0};
        end
      end
    end
    return crc;
  endfunction

  parse_state_e parse_state;
  logic pkt_active;
  logic [HDR_INDEX_W-1:0] hdr_index;
  logic [FIELD_W-1:0] hdr_beam;
  logic [CRC_W-1:0] hdr_crc;
  logic [GROUP_W-1:0] hdr_group;
  logic [BEAT_COUNT_W-1:0] hdr_beats;
  logic hdr_invalid;
  logic [BEAT_COUNT_W-1:0] payload_beat;
  logic beat_fire;
  logic [FIELD_W-1:0] beat_first;
  logic [FIELD_W-1:0] beat_count;
  logic [CRC_W-1:0] beat_crc;
  logic crc_error;
  logic beam_error;
  logic range_error;
  logic [FIELD_W:0] beat_end;
  logic class_pending;
  logic commit_pending;
  logic abandon_pending;
  logic write_pending;
  logic [GROUP_BITS-1:0] write_group;
  logic [AXIS_W-1:0] write_data;

  assign beat_fire = s_axis_tvalid && s_axis_tready;

  // Decode the second header beat
  assign beat_first = s_axis_tdata[15:0];
  assign beat_count = s_axis_tdata[31:16];
  assign beat_crc = crc_update(hdr_crc, s_axis_tdata, HDR1_CRC_BYTES);
  assign beat_end = {1'b0, beat_first} + {1'b0, beat_count};
  assign crc_error = beat_crc != s_axis_tdata[63:48];
  assign beam_error = hdr_beam != beam_id;
  assign range_error = (beat_first[2:0] != '0) || (beat_count[2:0] != '0) ||
      (beat_count == '0) || (beat_end > (FIELD_W + 1)'(NUM_CHANNELS));

  // Parse packets
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parse_state <= PARSE_HDR0;
      pkt_active <= 1'b0;
      hdr_index <= '0;
      hdr_beam <= '0;
      hdr_crc <= '0;
      hdr_group <= '0;
      hdr_beats <= '0;
      hdr_invalid <= 1'b0;
      payload_beat <= '0;
      class_pending <= 1'b0;
      commit_pending <= 1'b0;
      abandon_pending <= 1'b0;
      write_pending <= 1'b0;
      write_group <= '0;
      write_data <= '0;
    end else begin
      class_pending   <= 1'b0;
      commit_pending  <= 1'b0;
      abandon_pending <= 1'b0;
      write_pending   <= 1'b0;
      if (beat_fire) begin
        case (parse_state)
          PARSE_HDR0: begin
            pkt_active <= enable && !stop_after && !stop_request;
            hdr_index <= s_axis_tdata[HDR_INDEX_W-1:0];
            hdr_beam <= s_axis_tdata[63:48];
            hdr_crc <= crc_update(CRC_INIT, s_axis_tdata, AXIS_W / 8);
            parse_state <= s_axis_tlast ? PARSE_HDR0 : PARSE_HDR1;
          end
          PARSE_HDR1: begin
            hdr_group <= GROUP_W'(beat_first[FIELD_W-1:3]);
            hdr_beats <= BEAT_COUNT_W'(beat_count[FIELD_W-1:3]);
            hdr_invalid <= s_axis_tdata[32];
            payload_beat <= '0;
            if (s_axis_tlast) parse_state <= PARSE_HDR0;
            else if (crc_error || beam_error || range_error) parse_state <= PARSE_DISCARD;
            else begin
              parse_state   <= PARSE_PAYLOAD;
              class_pending <= pkt_active;
            end
          end
          PARSE_PAYLOAD: begin
            payload_beat <= payload_beat + 1'b1;
            write_pending <= pkt_active;
            write_group <= GROUP_BITS'(hdr_group + GROUP_W'(payload_beat));
            write_data <= s_axis_tdata;
            if (payload_beat == hdr_beats - 1'b1) begin
              parse_state <= s_axis_tlast ? PARSE_HDR0 : PARSE_DISCARD;
              commit_pending <= pkt_active && s_axis_tlast;
              abandon_pending <= pkt_active && !s_axis_tlast;
            end else if (s_axis_tlast) begin
              parse_state <= PARSE_HDR0;
              abandon_pending <= pkt_active;
            end
          end
          default: begin
            if (s_axis_tlast) parse_state <= PARSE_HDR0;
          end
        endcase
      end
    end
  end

  assign pkt.at_header = parse_state == PARSE_HDR0;
  assign pkt.in_payload = parse_state == PARSE_PAYLOAD;
  assign pkt.hdr_index = hdr_index;
  assign pkt.hdr_group = hdr_group;
  assign pkt.hdr_beats = hdr_beats;
  assign pkt.hdr_invalid = hdr_invalid;
  assign pkt.class_pending = class_pending;
  assign pkt.commit_pending = commit_pending;
  assign pkt.abandon_pending = abandon_pending;
  assign pkt.write_pending = write_pending;
  assign pkt.write_group = write_group;
  assign pkt.write_data = write_data;

  // Count header and length errors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= '0;
      if (beat_fire && pkt_active) begin
        if (parse_state == PARSE_HDR1) begin
          if (crc_error) events[int'(EV_CRC_ERROR)] <= 1'b1;
          else if (beam_error) events[int'(EV_BEAM_ERROR)] <= 1'b1;
          else if (range_error) events[int'(EV_RANGE_ERROR)] <= 1'b1;
          else if (s_axis_tlast) events[int'(EV_LENGTH_ERROR)] <= 1'b1;
        end else if (parse_state == PARSE_PAYLOAD) begin
          if (payload_beat == hdr_beats - 1'b1) begin
            if (!s_axis_tlast) events[int'(EV_LENGTH_ERROR)] <= 1'b1;
          end else if (s_axis_tlast) begin
            events[int'(EV_LENGTH_ERROR)] <= 1'b1;
          end
        end
      end
      if (beat_fire && parse_state == PARSE_HDR0 && s_axis_tlast && enable && !stop_after &&
        !stop_request) begin
        events[int'(EV_LENGTH_ERROR)] <= 1'b1;
      end
    end
  end

endmodule
