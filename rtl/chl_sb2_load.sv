// Stage-2 window loader

module chl_sb2_load
  import chl_pkg::*;
#(
    parameter int NUM_CHANNELS = 1024,
    parameter int NUM_COARSE = 64,
    localparam int NUM_SUBBANDS = NUM_CHANNELS / SUBBAND_CHANNELS,
    localparam int DELAY_BITS = $clog2(DELAY2_MAX + 1),
    localparam int DELAY1_BITS = $clog2(DELAY1_MAX + 1),
    localparam int ROW_WORDS = (S2_WINDOW_BEATS * AXI_DATA_W / S1_SUM_W + S2_LANES - 1) / S2_LANES,
    localparam int BANK_WORDS = (ROW_WORDS + 1) / 2,
    localparam int RAM_ADDR_W = $clog2(NUM_SUBBANDS * BANK_WORDS),
    localparam int COARSE_IDX_W = $clog2(NUM_COARSE),
    localparam int SUBBAND_IDX_W = $clog2(NUM_SUBBANDS)
) (
    input logic clk,
    input logic rst_n,
    input logic block_start,
    input logic run,
    input logic bank,
    input logic [TIER_W-1:0] tier,
    input logic [TIER_PART_W-1:0] s1_part,
    input logic [RING_POS_W-1:0] s1_block,
    input logic [RING_POS_W-1:0] s1_blocks,
    input logic [COARSE_W:0] pass_groups,
    input logic [RUN_W-1:0] pass_beats,
    input logic [FACTOR_W-1:0] k2_cache[NUM_SUBBANDS],
    input logic [FACTOR_W-1:0] k1_top,
    input logic release_valid,
    input logic release_buffer,
    input logic poison_valid,
    input logic [TIER_W-1:0] poison_tier,
    input logic [TIER_PART_W-1:0] poison_part,
    input logic [RECENT_W-1:0] poison_block,
    input logic [COARSE_IDX_W-1:0] poison_coarse,
    input logic [SUBBAND_IDX_W-1:0] poison_subband,
    input logic poison_failed,
    chl_mem_rd_if.client s1_rd,
    chl_tbl_rd_if.reader dmf_rd,
    chl_tbl_rd_if.reader dmc_sweep_rd,
    output logic [1:0] buffer_full,
    output logic [1:0] buffer_error,
    output logic [FACTOR_W-1:0] fine_dm[2][FINE_PER_COARSE],
    output logic [DELAY_BITS-1:0] top[2][NUM_SUBBANDS],
    output logic [DELAY1_BITS-1:0] top_channel_delay[2],
    output logic write_valid,
    output logic write_error,
    output logic write_buffer,
    output logic [RAM_ADDR_W-1:0] write_addr,
    output logic [1:0] write_part,
    output logic [AXI_DATA_W-1:0] write_data
);

  localparam int SUBBAND_CNT_W = SUBBAND_W + 1;
  localparam int COARSE_CNT_W = COARSE_W + 1;
  localparam int SUMS_PER_BEAT = AXI_DATA_W / S1_SUM_W;
  localparam int ROUND_W = $clog2(SUMS_PER_BEAT);
  localparam int RING_BEATS_W = RING_POS_W + ROUND_W;
  localparam int BEAT_IDX_W = $clog2(S2_WINDOW_BEATS);
  localparam int LOAD_PENDING_W = $clog2(S2_WINDOW_BEATS * MAX_SUBBANDS) + 1;
  // Poison map: the base words first, then the words of each tier, which has half the groups
  localparam int TIER_GROUP_W = COARSE_IDX_W - 1;
  localparam int TIER_WORDS_W = RECENT_W + TIER_GROUP_W;
  localparam int POISON_DEPTH = (2 + NUM_TIERS) * (2 ** TIER_WORDS_W);
  localparam int POISON_ADDR_W = $clog2(POISON_DEPTH);
  localparam int PREFIX_W = POISON_ADDR_W - TIER_WORDS_W;
  localparam int UPDATE_DEPTH = 16;
  localparam int UPDATE_PTR_W = $clog2(UPDATE_DEPTH);
  localparam int UPDATE_CNT_W = UPDATE_PTR_W + 1;
  localparam int WINDOW_SLOTS = 3;
  localparam int SCAN_STEP_W = $clog2(WINDOW_SLOTS);
  localparam int BACK_W = DELAY_BITS - BLOCK_W + 1;
  localparam int SPILL = S2_WINDOW_SAMPLES - BLOCK_SPECTRA;
  localparam int SWEEP_STEPS = 5;

  // Tier window placement: the lead-in of 64 sums, and a reach in sums relative to the slot
  localparam int TIER_LEAD = 64;
  localparam int LEAD_BEATS = TIER_LEAD / SUMS_PER_BEAT;
  localparam int REACH_W = DELAY_BITS + 2;
  localparam int PART_SUMS_W = BLOCK_W;

  typedef enum logic [2:0] {
    LD_IDLE,
    LD_FINE,
    LD_SETTLE,
    LD_TOP,
    LD_REQUEST,
    LD_WAIT
  } load_state_e;

  // Loader state
  load_state_e load_state;
  logic [COARSE_CNT_W-1:0] load_group;
  logic load_buffer;
  logic [SUBBAND_CNT_W-1:0] load_index;
  logic [1:0] fine_valid;
  logic [FINE_W-1:0] fine_slot[2];
  logic [2:0] top_valid;
  logic [SUBBAND_W-1:0] top_slot[3];
  logic [FACTOR_W-1:0] top_factor;
  logic [FACTOR_W-1:0] top_dm;
  logic [FACTOR_W-1:0] top_raw;
  logic [SWEEP_STEPS-1:0] sweep_valid;
  logic [LOAD_PENDING_W-1:0] load_pending;
  logic rd_req_valid;
  mem_req_t rd_req;

  typedef struct packed {
    logic [TIER_W-1:0] tier;
    logic [TIER_PART_W-1:0] part;
    logic [RECENT_W-1:0] block;
    logic [COARSE_IDX_W-1:0] coarse;
    logic [SUBBAND_IDX_W-1:0] subband;
    logic failed;
  } update_t;

  // Pass placement in the stage-1 ring
  logic signed [RING_BEATS_W+1:0] pass_beat;
  logic [PART_SUMS_W-1:0] part_sums;
  logic signed [REACH_W-1:0] reach_first;
  logic signed [REACH_W-1:0] reach_last;

  // Poison map updates
  update_t update_fifo[UPDATE_DEPTH];
  logic [UPDATE_PTR_W-1:0] update_wr_ptr;
  logic [UPDATE_PTR_W-1:0] update_rd_ptr;
  logic [UPDATE_CNT_W-1:0] update_count;
  logic update_read;
  logic update_write;
  update_t update_head;
  logic poison_wr_en;
  logic [POISON_ADDR_W-1:0] poison_wr_addr;
  logic [NUM_SUBBANDS-1:0] poison_wr_data;
  logic poison_rd_en;
  logic [POISON_ADDR_W-1:0] poison_rd_addr;
  logic [POISON_ADDR_W-1:0] scan_word;
  logic [NUM_SUBBANDS-1:0] poison_rd_data;

  // Poison map scan
  logic [RECENT_W-1:0] next_block;
  logic [RECENT_W-1:0] current_block;
  logic [RECENT_W-1:0] earlier_blocks;
  logic recent_full;
  logic [RECENT_W-1:0] next_use[NUM_PASSES];
  logic [RECENT_W-1:0] current_use[NUM_PASSES];
  logic [RECENT_W-1:0] earlier_uses[NUM_PASSES];
  logic [NUM_PASSES-1:0] uses_full;
  logic [RECENT_W-1:0] pass_current;
  logic [RECENT_W-1:0] pass_earlier;
  logic scan_start;
  logic scan_busy;
  logic scan_read;
  logic scan_read_q;
  logic [SUBBAND_CNT_W-1:0] scan_subband;
  logic [SCAN_STEP_W-1:0] scan_step;
  logic [DELAY_BITS-1:0] scan_top;
  logic signed [REACH_W-1:0] scan_old;
  logic signed [REACH_W-1:0] scan_new;
  logic [BACK_W-1:0] first_back;
  logic [BACK_W-1:0] last_back;
  logic [BACK_W-1:0] scan_back;
  logic [RECENT_W-1:0] scan_block;
  logic [SUBBAND_IDX_W-1:0] scan_subband_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker only.
  logic busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // Loader sequencing
  assign load_buffer = load_group[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_state   <= LD_IDLE;
      load_group   <= '0;
      load_index   <= '0;
      rd_req_valid <= 1'b0;
      buffer_full  <= '0;
    end else begin
      if (rd_req_valid && s1_rd.req_ready) rd_req_valid <= 1'b0;
      if (block_start) begin
        load_group  <= '0;
        buffer_full <= '0;
      end
      case (load_state)
        LD_IDLE: begin
          if (run && load_group < pass_groups && !buffer_full[load_buffer]) begin
            load_state <= LD_FINE;
            load_index <= '0;
          end
        end
        LD_FINE: begin
          load_index <= load_index + 1'b1;
          if (load_index == SUBBAND_CNT_W'(FINE_PER_COARSE - 1)) begin
            load_state <= LD_SETTLE;
            load_index <= '0;
          end
        end
        LD_SETTLE: begin
          if (fine_valid == '0) load_state <= LD_TOP;
        end
        LD_TOP: begin
          if (load_index < SUBBAND_CNT_W'(NUM_SUBBANDS)) begin
            load_index <= load_index + 1'b1;
          end else if (top_valid == '0) begin
            load_state <= LD_REQUEST;
            load_index <= '0;
          end
        end
        LD_REQUEST: begin
          if (!rd_req_valid || s1_rd.req_ready) begin
            rd_req_valid <= 1'b1;
            rd_req.ring <= RING_S1;
            rd_req.tier <= tier;
            rd_req.stream <= STREAM_W'(load_group * NUM_SUBBANDS) + STREAM_W'(load_index);
            rd_req.offset <= request_offset(top[load_buffer][load_index[SUBBAND_IDX_W-1:0]]);
            rd_req.beats <= request_beats(
                top[load_buffer][load_index[SUBBAND_IDX_W-1:0]][ROUND_W-1:0]
            );
            rd_req.tag <= TAG_W'({load_buffer, load_index[SUBBAND_W-1:0]});
            load_index <= load_index + 1'b1;
            if (load_index == SUBBAND_CNT_W'(NUM_SUBBANDS - 1)) load_state <= LD_WAIT;
          end
        end
        default: begin
          if (!rd_req_valid && load_pending == '0 && !scan_busy) begin
            load_state <= LD_IDLE;
            load_group <= load_group + 1'b1;
            buffer_full[load_buffer] <= 1'b1;
          end
        end
      endcase
      if (release_valid) begin
        buffer_full[release_buffer] <= 1'b0;
      end
    end
  end

  // Place the pass in its stream once: the slot, the part written by the pass, and the
  // lead-in of a tier pass. A tier part is a multiple of 32 sums, two beats or more.
  always_ff @(posedge clk) begin
    logic [RING_BEATS_W+1:0] part_beats;
    logic signed [RING_BEATS_W+1:0] slot_beat;
    logic [RING_BEATS_W+1:0] lead_beats;
    logic signed [REACH_W-1:0] part_first;
    logic signed [REACH_W-1:0] part_length;
    if (block_start) begin
      part_beats  = (RING_BEATS_W + 2)'(part_sums >> ROUND_W);
      slot_beat   = $signed({2'b0, s1_block, ROUND_W'(0)});
      lead_beats  = tier == '0 ? '0 : (RING_BEATS_W + 2)'(LEAD_BEATS);
      part_first  = $signed(REACH_W'(part_sums));
      part_length = $signed(REACH_W'(BLOCK_SPECTRA >> tier));
      pass_beat   <= slot_beat + $signed(part_beats - lead_beats);
      reach_first <= part_first - (tier == '0 ? '0 : REACH_W'(TIER_LEAD));
      reach_last  <= tier == '0 ? REACH_W'(BLOCK_SPECTRA - 1) : part_first + part_length - 1'b1;
    end
  end

  // A tier pass writes L = 256 / D sums at 256 s1_block + s1_part * L
  assign part_sums = tier == '0 ? '0 : PART_SUMS_W'(s1_part) << (BLOCK_W - int'(tier));

  // First beat of a window, wrapped into the stream with one add
  function automatic logic [OFFSET_W-1:0] request_offset(logic [DELAY_BITS-1:0] top_delay);
    logic [DELAY_BITS-ROUND_W:0] beats_back;
    logic signed [RING_BEATS_W+1:0] beat;
    beats_back = (DELAY_BITS - ROUND_W + 1)'(top_delay[DELAY_BITS-1:ROUND_W]) +
        (DELAY_BITS - ROUND_W + 1)'(top_delay[ROUND_W-1:0] != '0);
    beat = pass_beat - $signed((RING_BEATS_W + 2)'(beats_back));
    if (beat < 0) beat = beat + $signed({2'b0, s1_blocks, ROUND_W'(0)});
    return OFFSET_W'(beat);
  endfunction

  // Request only the beats that hold window sums, so that an error past the window fails no group.
  // A window that starts on a beat boundary takes one beat less than pass_beats.
  function automatic logic [RUN_W-1:0] request_beats(logic [ROUND_W-1:0] top_round);
    return pass_beats - RUN_W'(top_round == '0);
  endfunction

  assign s1_rd.req_valid = rd_req_valid;
  assign s1_rd.req = rd_req;

  // Read the fine DMs of the group
  assign dmf_rd.en = load_state == LD_FINE;
  assign dmf_rd.bank = bank;
  assign dmf_rd.addr = {tier, load_group[COARSE_W-1:0], load_index[FINE_W-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fine_valid <= '0;
    end else begin
      fine_valid <= {fine_valid[0], dmf_rd.en};
    end
    fine_slot[0] <= load_index[FINE_W-1:0];
    fine_slot[1] <= fine_slot[0];
    if (fine_valid[1]) fine_dm[load_buffer][fine_slot[1]] <= dmf_rd.data;
  end

  // Read the coarse DM of the group for the stage-1 delay of the highest channel
  assign dmc_sweep_rd.en   = load_state == LD_FINE && load_index == '0;
  assign dmc_sweep_rd.bank = bank;
  assign dmc_sweep_rd.addr = {tier, load_group[COARSE_W-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_valid <= '0;
    end else begin
      sweep_valid <= {sweep_valid[SWEEP_STEPS-2:0], dmc_sweep_rd.en};
    end
  end

  // Compute the top delay of every subband. The multiplier first forms the highest channel's
  // stage-1 delay, which is done before the fine DMs have settled.
  always_ff @(posedge clk) begin
    logic top_issue;
    top_issue = load_state == LD_TOP && load_index < SUBBAND_CNT_W'(NUM_SUBBANDS);
    if (!rst_n) begin
      top_valid <= '0;
    end else begin
      top_valid <= {top_valid[1:0], top_issue};
    end
    if (sweep_valid[1]) begin
      top_factor <= k1_top;
      top_dm <= dmc_sweep_rd.data;
    end else begin
      top_factor <= k2_cache[load_index[SUBBAND_IDX_W-1:0]];
      top_dm <= fine_dm[load_buffer][FINE_PER_COARSE-1];
    end
    if (sweep_valid[SWEEP_STEPS-1]) begin
      top_channel_delay[load_buffer] <= top_raw > FACTOR_W'(DELAY1_MAX) ?
          DELAY1_BITS'(DELAY1_MAX) : top_raw[DELAY1_BITS-1:0];
    end
    top_slot[0] <= SUBBAND_W'(load_index);
    top_slot[1] <= top_slot[0];
    top_slot[2] <= top_slot[1];
    if (top_valid[2]) begin
      top[load_buffer][top_slot[2][SUBBAND_IDX_W-1:0]] <= top_raw > FACTOR_W'(DELAY2_MAX) ? DELAY_BITS'(DELAY2_MAX) :
          top_raw[DELAY_BITS-1:0];
    end
  end

  chl_sb_delay u_top_delay (
      .clk(clk),
      .factor(top_factor),
      .dm(top_dm),
      .delay(top_raw)
  );

  // Count beats still to come
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_pending <= '0;
    end else begin
      load_pending <= load_pending +
          ((rd_req_valid && s1_rd.req_ready) ? LOAD_PENDING_W'(rd_req.beats) : '0) -
          LOAD_PENDING_W'(write_valid);
    end
  end

  // Register the returned beats
  always_ff @(posedge clk) begin
    logic [ SUBBAND_W-1:0] subband;
    logic [BEAT_IDX_W-1:0] beat;
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= s1_rd.rsp_valid;
    end
    subband = s1_rd.rsp_tag[SUBBAND_W-1:0];
    beat = s1_rd.rsp_beat[BEAT_IDX_W-1:0];
    write_error  <= s1_rd.rsp_error;
    write_buffer <= s1_rd.rsp_tag[SUBBAND_W];
    write_data   <= s1_rd.rsp_error ? '0 : s1_rd.rsp_data;
    write_part   <= beat[1:0];
    write_addr   <= RAM_ADDR_W'(subband * BANK_WORDS) + RAM_ADDR_W'(beat[BEAT_IDX_W-1:2]);
  end

  // Number the base passes as stage 1 does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_block <= '0;
      current_block <= '0;
      earlier_blocks <= '0;
      recent_full <= 1'b0;
    end else if (block_start && tier == '0) begin
      next_block <= next_block + 1'b1;
      current_block <= next_block;
      earlier_blocks <= recent_full ? '1 : next_block;
      if (next_block == '1) recent_full <= 1'b1;
    end
  end

  // Number the slot uses of each tier, one per pass that starts a slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_use <= '{default: '0};
      current_use <= '{default: '0};
      earlier_uses <= '{default: '0};
      uses_full <= '0;
    end else if (block_start && tier != '0 && s1_part == '0) begin
      next_use[tier] <= next_use[tier] + 1'b1;
      current_use[tier] <= next_use[tier];
      earlier_uses[tier] <= uses_full[tier] ? '1 : next_use[tier];
      if (next_use[tier] == '1) uses_full[tier] <= 1'b1;
    end
  end

  assign pass_current = tier == '0 ? current_block : current_use[tier];
  assign pass_earlier = tier == '0 ? earlier_blocks : earlier_uses[tier];

  // Queue the result of every stage-1 run. A slot is read only while it holds one of the last
  // S2_REACH_BLOCKS blocks, or of a tier's last 33 slot uses, so the map is indexed by block number
  // or slot use rather than by slot.
  assign update_head  = update_fifo[update_rd_ptr];

  always_ff @(posedge clk) begin
    if (poison_valid) begin
      update_fifo[update_wr_ptr].tier    <= poison_tier;
      update_fifo[update_wr_ptr].part    <= poison_part;
      update_fifo[update_wr_ptr].block   <= poison_block;
      update_fifo[update_wr_ptr].coarse  <= poison_coarse;
      update_fifo[update_wr_ptr].subband <= poison_subband;
      update_fifo[update_wr_ptr].failed  <= poison_failed;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_wr_ptr <= '0;
      update_rd_ptr <= '0;
      update_count  <= '0;
      update_write  <= 1'b0;
    end else begin
      update_write <= update_read;
      if (poison_valid) update_wr_ptr <= update_wr_ptr + 1'b1;
      if (update_write) update_rd_ptr <= update_rd_ptr + 1'b1;
      update_count <= update_count + UPDATE_CNT_W'(poison_valid) - UPDATE_CNT_W'(update_write);
    end
  end

  // Read, then write back one group word per update. The scan waits in the read cycle.
  assign update_read = update_count != '0 && !update_write;

  // A later part of a tier slot adds its failure, and the part that starts the slot replaces it
  always_comb begin
    poison_wr_data = poison_rd_data;
    poison_wr_data[update_head.subband] = update_head.failed ||
        (update_head.part != '0 && poison_rd_data[update_head.subband]);
  end

  function automatic logic [POISON_ADDR_W-1:0] poison_word(logic [TIER_W-1:0] word_tier,
                                                           logic [RECENT_W-1:0] use_number,
                                                           logic [COARSE_IDX_W-1:0] coarse);
    if (word_tier == '0) return POISON_ADDR_W'({use_number, coarse});
    return {PREFIX_W'(word_tier) + PREFIX_W'(1), use_number, coarse[TIER_GROUP_W-1:0]};
  endfunction

  assign poison_wr_en = update_write;
  assign poison_wr_addr = poison_word(update_head.tier, update_head.block, update_head.coarse);
  assign poison_rd_en = update_read || scan_read;
  assign poison_rd_addr = update_read ? poison_wr_addr : scan_word;
  assign scan_word = poison_word(tier, scan_block, load_group[COARSE_IDX_W-1:0]);

  chl_ram_1w1r #(
      .DEPTH(POISON_DEPTH),
      .WIDTH(NUM_SUBBANDS)
  ) u_poison (
      .clk(clk),
      .wr_en(poison_wr_en),
      .wr_addr(poison_wr_addr),
      .wr_data(poison_wr_data),
      .rd_en(poison_rd_en),
      .rd_addr(poison_rd_addr),
      .rd_data(poison_rd_data)
  );

  // Visit the block slots of each subband window, at most three
  assign scan_start = load_state == LD_TOP && load_index >= SUBBAND_CNT_W'(NUM_SUBBANDS) &&
      top_valid == '0;
  assign scan_busy = scan_subband < SUBBAND_CNT_W'(NUM_SUBBANDS) || scan_read_q;
  // The slots reached are those of the sums that a sample can use: from the window start to the
  // pass's last sum, or to SPILL sums past the top delay when that comes first. Counted back from
  // the pass's slot, relative to its first sum.
  assign scan_top = top[load_buffer][scan_subband[SUBBAND_IDX_W-1:0]];
  assign scan_old = $signed(REACH_W'(scan_top)) - reach_first;
  assign scan_new = $signed(REACH_W'(scan_top)) - REACH_W'(SPILL) - reach_last;
  assign first_back = scan_old <= 0 ? '0 :
      BACK_W'((scan_old + REACH_W'(BLOCK_SPECTRA - 1)) >>> BLOCK_W);
  assign last_back = scan_new <= 0 ? '0 :
      BACK_W'((scan_new + REACH_W'(BLOCK_SPECTRA - 1)) >>> BLOCK_W);
  assign scan_back = last_back + BACK_W'(scan_step);
  assign scan_read = scan_subband < SUBBAND_CNT_W'(NUM_SUBBANDS) && !update_read &&
      scan_back <= first_back && (BACK_W + 1)'(scan_back) <= (BACK_W + 1)'(pass_earlier);
  assign scan_block = pass_current - RECENT_W'(scan_back);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_subband <= SUBBAND_CNT_W'(NUM_SUBBANDS);
      scan_step <= '0;
      scan_read_q <= 1'b0;
    end else begin
      scan_read_q <= scan_read;
      if (scan_start) begin
        scan_subband <= '0;
        scan_step <= '0;
      end else if (scan_subband < SUBBAND_CNT_W'(NUM_SUBBANDS) && !update_read) begin
        if (scan_step == SCAN_STEP_W'(WINDOW_SLOTS - 1)) begin
          scan_step <= '0;
          scan_subband <= scan_subband + 1'b1;
        end else begin
          scan_step <= scan_step + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    scan_subband_q <= scan_subband[SUBBAND_IDX_W-1:0];
  end

  // Mark a window with a failed beat or a poisoned block slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_error <= '0;
    end else begin
      if (load_state == LD_FINE && load_index == '0) buffer_error[load_buffer] <= 1'b0;
      if (write_valid && write_error) buffer_error[write_buffer] <= 1'b1;
      if (scan_read_q && poison_rd_data[scan_subband_q]) buffer_error[load_buffer] <= 1'b1;
    end
  end

  assign busy = load_state != LD_IDLE;

endmodule
