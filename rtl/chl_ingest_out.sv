// Drain read stage and output FIFO

module chl_ingest_out
  import chl_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024
) (
    input logic clk,
    input logic rst_n,

    // Drain and release
    input logic issue_fire,
    input logic release_fire,
    input logic release_data,
    input spec_beat_t drain_meta,
    input logic [$clog2(NUM_CHANNELS/GROUP_CHANNELS)-1:0] drain_group,
    input logic drain_present,
    input logic drain_invalid,
    input logic [INDEX_W-1:0] head,
    input logic restart_mark,
    input logic release_bank,
    input logic [AXIS_W-1:0] ram_rd_data,

    // Spectrum stream
    chl_spec_if.source spec_out,
    output logic issue_credit,
    output logic empty
);

  localparam int NUM_GROUPS = NUM_CHANNELS / GROUP_CHANNELS;
  localparam int GROUP_BITS = $clog2(NUM_GROUPS);
  localparam logic [GROUP_BITS-1:0] LAST_GROUP = GROUP_BITS'(NUM_GROUPS - 1);
  localparam int OUT_DEPTH = 4;
  localparam int OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int OUT_COUNT_W = OUT_PTR_W + 1;

  spec_beat_t stage_beat;
  logic stage_valid;
  logic stage_read;
  spec_beat_t out_fifo[OUT_DEPTH];
  logic [OUT_PTR_W-1:0] out_wr_ptr;
  logic [OUT_PTR_W-1:0] out_rd_ptr;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_push;
  logic out_pop;

  // Issue a group only when the FIFO has room for it and the beat already in the stage
  assign issue_credit = (out_count + OUT_COUNT_W'(stage_valid)) < OUT_COUNT_W'(OUT_DEPTH);

  // Read stage: one group or one fill marker per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_read  <= 1'b0;
      stage_beat  <= '0;
    end else begin
      stage_valid <= issue_fire || (release_fire && !release_data);
      stage_read  <= issue_fire;
      if (issue_fire) begin
        stage_beat <= drain_meta;
        stage_beat.kind <= SPEC_GROUP;
        stage_beat.group <= GROUP_W'(drain_group);
        stage_beat.present <= drain_present;
        stage_beat.invalid <= drain_invalid;
        stage_beat.last <= drain_group == LAST_GROUP;
        stage_beat.data <= '0;
      end else if (release_fire) begin
        stage_beat <= '0;
        stage_beat.kind <= SPEC_FILL;
        stage_beat.index <= head;
        stage_beat.restart <= restart_mark;
        stage_beat.bank <= release_bank;
        stage_beat.last <= 1'b1;
      end
    end
  end

  // Output FIFO
  assign out_push = stage_valid;
  assign out_pop = spec_out.valid && spec_out.ready;
  assign spec_out.valid = out_count != '0;
  assign spec_out.beat = out_fifo[out_rd_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_wr_ptr <= '0;
      out_rd_ptr <= '0;
      out_count  <= '0;
    end else begin
      if (out_push) out_wr_ptr <= out_wr_ptr + 1'b1;
      if (out_pop) out_rd_ptr <= out_rd_ptr + 1'b1;
      out_count <= out_count + OUT_COUNT_W'(out_push) - OUT_COUNT_W'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) begin
      out_fifo[out_wr_ptr] <= stage_beat;
      if (stage_read) out_fifo[out_wr_ptr].data <= ram_rd_data;
    end
  end

  assign empty = !stage_valid && out_count == '0;

endmodule
