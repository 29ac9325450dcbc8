// Boxcar search hit queue and divider

module chl_bxs_queue
  import chl_pkg::*;
  import chl_bxs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pipeline control
    input  logic advance,
    output logic hit_room,
    output logic marker_pending,

    // Hits, finalization and block slots
    chl_bxs_pick_if.sink picked,
    chl_bxs_fin_if.divider fin,
    chl_bxs_slot_if.staging slots,

    // Records for clustering
    chl_hit_if.source hit_out,
    output logic [NUM_EVENTS-1:0] events,
    output logic [NUM_TIERS-1:0] tier_hits,
    output logic [NUM_TIERS-1:0] tier_passes
);

  localparam int NUM_W = FIN_NUM_W;
  localparam int SNR_NUM_W = EXCESS_W + 8;
  localparam int SAT_SHIFT = 16;
  localparam int HIT_DEPTH = 8;
  localparam int HIT_COUNT_W = $clog2(HIT_DEPTH + 1);
  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [2:0] {
    OP_HIT,
    OP_DM_END,
    OP_BLOCK_END,
    OP_MEAN,
    OP_VAR
  } op_e;

  typedef struct packed {
    hit_kind_e kind;
    logic [DM_W-1:0] dm;
    logic [SWEEP_W-1:0] sweep;
    logic [BLOCK_W-1:0] time_offset;
    logic [WIDTH_CODE_W-1:0] code;
    logic fault;
    logic slot;
    logic [SNR_NUM_W-1:0] numerator;
    logic [DIVISOR_W-1:0] divisor;
  } entry_t;

  typedef struct packed {
    op_e op;
    logic [DM_W-1:0] dm;
    logic [SWEEP_W-1:0] sweep;
    logic [BLOCK_W-1:0] time_offset;
    logic [WIDTH_CODE_W-1:0] code;
    logic fault;
    logic slot;
    logic saturated;
  } div_tag_t;

  localparam int DIV_TAG_W = $bits(div_tag_t);

  // Scan markers
  logic marker_dm_end;
  logic marker_block_end;
  logic [DM_W-1:0] marker_dm;
  logic [SWEEP_W-1:0] marker_sweep;
  logic marker_fault;
  logic marker_slot;

  // Hit queue and divider
  logic [HIT_COUNT_W-1:0] hit_count;
  logic hit_empty;
  logic hit_push;
  logic hit_pop;
  entry_t hit_entry;
  entry_t hit_head;
  logic div_enable;
  logic div_in_valid;
  logic [NUM_W-1:0] div_numerator;
  logic [DIVISOR_W-1:0] div_denominator;
  div_tag_t div_in_tag;
  logic div_out_valid;
  logic [QUO_W-1:0] div_quotient;
  logic [DIV_TAG_W-1:0] div_out_bits;
  div_tag_t div_out_tag;
  logic head_saturated;
  logic fin_grant;

  // Output queue
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_empty;
  logic out_push;
  logic out_pop;
  hit_t out_record;

  // Report room and pending markers to the pipeline
  assign hit_room = hit_count <= HIT_COUNT_W'(HIT_DEPTH - 2);
  assign marker_pending = marker_dm_end || marker_block_end;

  // Queue the hit, then the scan markers
  always_comb begin
    hit_entry = '0;
    hit_push  = 1'b0;
    if (advance && picked.valid && picked.hit) begin
      hit_push = 1'b1;
      hit_entry.kind = HIT_HIT;
      hit_entry.dm = picked.dm;
      hit_entry.sweep = picked.sweep;
      hit_entry.time_offset = picked.time_offset;
      hit_entry.code = picked.code;
      hit_entry.fault = picked.fault;
      hit_entry.slot = picked.slot;
      hit_entry.numerator = {picked.excess, 8'd0};
      hit_entry.divisor = picked.divisor;
    end else if (hit_count < HIT_COUNT_W'(HIT_DEPTH) && (marker_dm_end || marker_block_end)) begin
      hit_push = 1'b1;
      hit_entry.kind = marker_dm_end ? HIT_DM_END : HIT_BLOCK_END;
      hit_entry.dm = marker_dm;
      hit_entry.sweep = marker_dm_end ? marker_sweep : '0;
      hit_entry.fault = marker_fault;
      hit_entry.slot = marker_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marker_dm_end <= 1'b0;
      marker_block_end <= 1'b0;
    end else if (advance && picked.valid && picked.last) begin
      marker_dm_end <= 1'b1;
      marker_block_end <= picked.block_last;
    end else if (hit_push && marker_dm_end) begin
      marker_dm_end <= 1'b0;
    end else if (hit_push && marker_block_end) begin
      marker_block_end <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && picked.valid && picked.last) begin
      marker_dm <= picked.dm;
      marker_sweep <= picked.sweep;
      marker_fault <= picked.fault;
      marker_slot <= picked.slot;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // The count guards the queues, so their full flags are left open
  chl_mem_fifo #(
      .DEPTH(HIT_DEPTH),
      .WIDTH($bits(entry_t))
  ) u_hit_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(hit_push),
      .push_data(hit_entry),
      .pop(hit_pop),
      .head(hit_head),
      .empty(hit_empty),
      .full(),
      .count(hit_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Feed the divider, finalization first
  assign div_enable = out_count <= OUT_COUNT_W'(OUT_DEPTH - 2);
  assign fin_grant = div_enable && fin.request;
  assign hit_pop = div_enable && !fin.request && !hit_empty;
  assign head_saturated = hit_head.kind == HIT_HIT &&
      NUM_W'(hit_head.numerator) >= NUM_W'({hit_head.divisor, SAT_SHIFT'(0)});

  always_comb begin
    div_in_valid = fin_grant || hit_pop;
    div_in_tag   = '0;
    if (fin.request) begin
      div_in_tag.op   = fin.request_var ? OP_VAR : OP_MEAN;
      div_numerator   = fin.numerator;
      div_denominator = fin.denominator;
    end else begin
      unique case (hit_head.kind)
        HIT_DM_END: div_in_tag.op = OP_DM_END;
        HIT_BLOCK_END: div_in_tag.op = OP_BLOCK_END;
        default: div_in_tag.op = OP_HIT;
      endcase
      div_in_tag.dm = hit_head.dm;
      div_in_tag.sweep = hit_head.sweep;
      div_in_tag.time_offset = hit_head.time_offset;
      div_in_tag.code = hit_head.code;
      div_in_tag.fault = hit_head.fault;
      div_in_tag.slot = hit_head.slot;
      div_in_tag.saturated = head_saturated;
      div_numerator = (hit_head.kind == HIT_HIT && !head_saturated) ? NUM_W'(hit_head.numerator) : '0;
      div_denominator = hit_head.kind == HIT_HIT ? hit_head.divisor : DIVISOR_W'(1);
    end
  end

  chl_bxs_div #(
      .NUM_W(NUM_W),
      .DEN_W(DIVISOR_W),
      .QUO_W(QUO_W),
      .TAG_W(DIV_TAG_W)
  ) u_div (
      .clk(clk),
      .rst_n(rst_n),
      .enable(div_enable),
      .in_valid(div_in_valid),
      .numerator(div_numerator),
      .denominator(div_denominator),
      .in_tag(div_in_tag),
      .out_valid(div_out_valid),
      .quotient(div_quotient),
      .out_tag(div_out_bits)
  );

  assign div_out_tag = div_out_bits;

  // Hand finalization its results
  assign fin.grant = fin_grant;
  assign fin.mean_valid = div_enable && div_out_valid && div_out_tag.op == OP_MEAN;
  assign fin.var_valid = div_enable && div_out_valid && div_out_tag.op == OP_VAR;
  assign fin.quotient = div_quotient;

  // Collect records for clustering
  assign out_push = div_enable && div_out_valid &&
      (div_out_tag.op == OP_HIT || div_out_tag.op == OP_DM_END || div_out_tag.op == OP_BLOCK_END);

  always_comb begin
    out_record = '0;
    out_record.tier = slots.tier[div_out_tag.slot];
    out_record.dm = div_out_tag.dm;
    out_record.sweep = div_out_tag.sweep;
    out_record.block_index = slots.index[div_out_tag.slot];
    out_record.flush = slots.flush[div_out_tag.slot];
    out_record.fault = div_out_tag.fault;
    unique case (div_out_tag.op)
      OP_DM_END: out_record.kind = HIT_DM_END;
      OP_BLOCK_END: out_record.kind = HIT_BLOCK_END;
      default: begin
        out_record.kind = HIT_HIT;
        out_record.time_offset = div_out_tag.time_offset;
        out_record.width_code = div_out_tag.code;
        out_record.snr = div_out_tag.saturated ? '1 : div_quotient[SNR_W-1:0];
      end
    endcase
  end

  /* verilator lint_off PINCONNECTEMPTY */
  chl_mem_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(hit_t))
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(out_push),
      .push_data(out_record),
      .pop(out_pop),
      .head(hit_out.hit),
      .empty(out_empty),
      .full(),
      .count(out_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign hit_out.valid = !out_empty;
  assign out_pop = hit_out.valid && hit_out.ready;

  // Count hits and searched blocks of the base pass, and those of each tier on their own. The
  // register file has no tier counters yet, so the tier outputs are left open at the top.
  always_comb begin
    events = '0;
    events[int'(EV_HITS)] = out_pop && hit_out.hit.tier == '0 && hit_out.hit.kind == HIT_HIT;
    events[int'(EV_BLOCKS)] = out_pop && hit_out.hit.tier == '0 &&
        hit_out.hit.kind == HIT_BLOCK_END;
    for (int k = 0; k < NUM_TIERS; k++) begin
      tier_hits[k] = out_pop && hit_out.hit.tier == TIER_W'(k + 1) && hit_out.hit.kind == HIT_HIT;
      tier_passes[k] = out_pop && hit_out.hit.tier == TIER_W'(k + 1) &&
          hit_out.hit.kind == HIT_BLOCK_END;
    end
  end

endmodule
