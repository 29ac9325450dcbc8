// Boxcar search checker

module chl_bxs_chk
  import chl_pkg::*;
#(
    parameter int NUM_COARSE = 64,
    localparam int STAGES = 7,
    localparam int HIT_DEPTH = 8,
    localparam int OUT_DEPTH = 4,
    localparam int FIN_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic dd_valid,
    input logic dd_ready,
    input dd_sample_t sample,
    input logic hit_valid,
    input logic hit_ready,
    input hit_t hit,
    input logic thresh_en,
    input logic expect_dm_first,
    input logic expect_block_first,
    input logic [BLOCK_W-1:0] last_time,
    input logic [DM_W-1:0] last_dm,
    input logic [SWEEP_W-1:0] last_sweep,
    input logic [2:0] prep_state,
    input logic [$clog2(MAX_WIDTH):0] fetch_count,
    input logic active_sel,
    input logic [STAGES:1] stage_valid,
    input logic [STAGES:1] stage_sel,
    input logic bank_write,
    input logic hit_push,
    input logic hit_pop,
    input logic [$clog2(HIT_DEPTH):0] hit_count,
    input logic out_push,
    input logic out_pop,
    input logic [$clog2(OUT_DEPTH):0] out_count,
    input logic fin_push,
    input logic [$clog2(FIN_DEPTH+1)-1:0] fin_level,
    input logic block_start,
    input logic tail_rd,
    input logic tail_wr,
    input logic state_rd,
    input logic state_wr,
    input logic seen_update
);

  localparam int NUM_DMS = FINE_PER_COARSE * NUM_COARSE;
  localparam logic [2:0] PREP_FETCH = 3'd0;
  localparam logic [2:0] PREP_TABLE = 3'd2;
  localparam int LANE_W = 3;

  logic old_bank_busy;

  always_comb begin
    old_bank_busy = 1'b0;
    for (int i = 1; i <= STAGES; i++) begin
      if (stage_valid[i] && stage_sel[i] != active_sel) old_bank_busy = 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // Disable on the reset as the flops sample it. Its current value has already
  // risen when the only edge of a one-edge reset is checked.
  default disable iff (!$sampled(
      rst_n
  ));

  // Samples from stage 2
  dd_held :
  assert property (dd_valid && !dd_ready |=> dd_valid && $stable(sample));

  dd_first_marks :
  assert property (dd_valid && dd_ready |-> sample.dm_first == expect_dm_first);

  dd_time_order :
  assert property (dd_valid && dd_ready |->
                   sample.time_offset == (expect_dm_first ? '0 : last_time + 1'b1));

  dd_dm_order :
  assert property (dd_valid && dd_ready && !expect_dm_first |-> sample.dm == last_dm);

  // Compare with the identity operator, because stage 2 may leave the sweep unknown for a
  // whole trial
  dd_sweep_constant :
  assert property (dd_valid && dd_ready && !expect_dm_first |-> sample.sweep === last_sweep);

  dd_block_first_dm :
  assert property (dd_valid && dd_ready && expect_block_first |-> sample.dm == '0);

  dd_block_last :
  assert property (dd_valid && dd_ready && sample.block_last |->
                   sample.dm_last && sample.dm == DM_W'(NUM_DMS - 1));

  // Hit stream
  hit_held :
  assert property (hit_valid && !hit_ready |=> hit_valid && $stable(hit));

  hit_block_end_sweep :
  assert property (hit_valid && hit.kind == HIT_BLOCK_END |-> hit.sweep == '0);

  hit_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !hit_valid);

  // Queues
  hit_no_overflow :
  assert property (hit_push |-> hit_count < ($clog2(HIT_DEPTH) + 1)'(HIT_DEPTH) || hit_pop);

  hit_no_underflow :
  assert property (hit_pop |-> hit_count != '0);

  out_no_overflow :
  assert property (out_push |-> out_count < ($clog2(OUT_DEPTH) + 1)'(OUT_DEPTH) || out_pop);

  out_no_underflow :
  assert property (out_pop |-> out_count != '0);

  fin_no_overflow :
  assert property (fin_push |-> int'(fin_level) < FIN_DEPTH);

  // Thresholds of the next trial never overwrite those of samples still in flight
  bank_free :
  assert property (bank_write |-> !old_bank_busy);

  table_reads :
  assert property (thresh_en |-> prep_state == PREP_TABLE);

  block_start_pulse :
  assert property (block_start |-> dd_valid && dd_ready && expect_block_first);

  // One-port RAMs of the prefetch
  tail_port_shared :
  assert property (!(tail_rd && tail_wr));

  // Tail words are written between fetches, so no write holds the prefetch
  tail_write_apart :
  assert property (tail_wr |-> !(prep_state == PREP_FETCH && fetch_count[LANE_W-1:0] == '0));

  state_port_shared :
  assert property (!(state_rd && state_wr));

  seen_settled :
  assert property (state_rd |-> !seen_update);

endmodule

bind chl_bxs chl_bxs_chk #(
    .NUM_COARSE(NUM_COARSE)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dd_valid(dd_in.valid),
    .dd_ready(dd_in.ready),
    .sample(dd_in.sample),
    .hit_valid(hit_out.valid),
    .hit_ready(hit_out.ready),
    .hit(hit_out.hit),
    .thresh_en(thresh_rd.en),
    .expect_dm_first(expect_dm_first),
    .expect_block_first(expect_block_first),
    .last_time(stage_time[1]),
    .last_dm(stage_dm[1]),
    .last_sweep(stage_sweep[1]),
    .prep_state(u_prep.prep_state),
    .fetch_count(u_prep.fetch_count),
    .active_sel(active_sel),
    .stage_valid(stage_valid),
    .stage_sel(stage_sel),
    .bank_write(u_prep.thresh_valid[1]),
    .hit_push(hit_push),
    .hit_pop(hit_pop),
    .hit_count(hit_count),
    .out_push(out_push),
    .out_pop(out_pop),
    .out_count(out_count),
    .fin_push(fin_push),
    .fin_level(fin_level),
    .block_start(block_start),
    .tail_rd(u_prep.tail_rd_en),
    .tail_wr(u_prep.tail_wr_en),
    .state_rd(u_prep.state_rd_en),
    .state_wr(u_prep.state_wr_en),
    .seen_update(u_prep.seen_set || u_prep.seen_clear)
);
