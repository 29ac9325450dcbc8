// Stage-2 masked-spectra fraction of the tier passes

module chl_sb2_tier_mask
  import chl_pkg::*;
#(
    localparam int DELAY_BITS = $clog2(DELAY2_MAX + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic pass_start,
    input logic [TIER_W-1:0] tier,
    input logic [BLOCK_SPECTRA-1:0] spectrum_mask,
    input logic [7:0] mask_frac,
    input logic trial_start,
    input logic [DELAY_BITS-1:0] trial_delay,
    input logic sample_valid,
    input logic sample_advance,
    input logic [BLOCK_W-1:0] sample_time,
    output logic sample_masked
);

  // Pass shape
  localparam int LEAD = 64;
  localparam int MAX_PART = BLOCK_SPECTRA / 2;
  localparam int OUTPUTS = LEAD + MAX_PART;
  localparam int TIER_IDX_W = $clog2(NUM_TIERS);

  // One ring of tier-spectrum masks per tier, in words of 256 spectra, each word with the count of
  // masked spectra before it. The ring holds every word that the longest window and the pass touch.
  localparam int WORD_BITS = BLOCK_SPECTRA;
  localparam int WORD_W = BLOCK_W;
  localparam int REACH = LEAD + 1 + DELAY2_MAX + MAX_PART;
  localparam int RING_WORDS = (REACH + 2 * (WORD_BITS - 1)) / WORD_BITS;
  localparam int RING_SPECTRA = RING_WORDS * WORD_BITS;
  localparam int POS_W = $clog2(RING_SPECTRA);
  localparam int RING_IDX_W = $clog2(RING_WORDS);
  localparam int RAM_DEPTH = NUM_TIERS * RING_WORDS;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  // Cumulative counts wrap. Only differences across one ring are used.
  localparam int CUMULATIVE_W = 16;
  localparam int RAM_W = WORD_BITS + CUMULATIVE_W;

  // Window count, as in the base
  localparam int COUNT_W = DELAY_BITS + 1;
  localparam int LEAD_COUNT_W = $clog2(LEAD + 1);
  localparam int PART_COUNT_W = $clog2(MAX_PART + 1);

  typedef struct packed {
    logic [CUMULATIVE_W-1:0] preceding;
    logic [WORD_BITS-1:0] masks;
  } ring_word_t;

  // Tier state, indexed by the tier
  logic [POS_W-1:0] ring_pos[NUM_PASSES];
  logic [CUMULATIVE_W-1:0] running[NUM_PASSES];
  logic [LEAD-1:0] recent[NUM_PASSES];

  // Pass set-up, indexed by cycles after the pass start
  logic [2:1] pass_valid;
  logic [TIER_W-1:0] pass_tier;
  logic [TIER_W-1:0] pass_shift;
  logic [POS_W-1:0] pass_pos;
  logic fresh_word;
  logic [MAX_PART-1:0] pass_masks;
  logic [PART_COUNT_W-1:0] pass_count;
  logic [LEAD_COUNT_W-1:0] lead_count;
  logic [BLOCK_SPECTRA-1:0] entering;
  logic [CUMULATIVE_W-1:0] front_count;

  // Ring port
  logic ram_en;
  logic ram_we;
  logic [RAM_ADDR_W-1:0] ram_addr;
  logic [RAM_ADDR_W-1:0] pass_addr;
  ring_word_t ram_wdata;
  ring_word_t ram_rdata;

  // Trial set-up, indexed by cycles after the trial start
  /* verilator lint_off UNUSEDSIGNAL */
  // The last two stages are observed by the bound checker only.
  logic [4:1] setup_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RAM_ADDR_W-1:0] first_addr;
  logic [RAM_ADDR_W-1:0] second_addr;
  logic [POS_W:0] lead;
  logic signed [POS_W+1:0] start;
  logic [RING_IDX_W-1:0] first_word;
  logic [CUMULATIVE_W-1:0] first_preceding;
  logic [CUMULATIVE_W-1:0] first_before;

  function automatic logic [RAM_ADDR_W-1:0] ring_addr(logic [TIER_W-1:0] ring_tier,
                                                      logic [RING_IDX_W-1:0] word);
    return RAM_ADDR_W'(TIER_IDX_W'(ring_tier - 1'b1) * RING_WORDS) + RAM_ADDR_W'(word);
  endfunction

  // Form the tier spectra of the pass: masked when all D base spectra are
  always_ff @(posedge clk) begin
    if (pass_start) begin
      pass_masks <= '0;
      for (int i = 0; i < MAX_PART; i++) begin
        case (tier)
          TIER_W'(1): pass_masks[i] <= &spectrum_mask[2*i+:2];
          TIER_W'(2): if (i < MAX_PART / 2) pass_masks[i] <= &spectrum_mask[4*i+:4];
          default: if (i < MAX_PART / 4) pass_masks[i] <= &spectrum_mask[8*i+:8];
        endcase
      end
      pass_tier  <= tier;
      pass_shift <= tier;
      pass_pos   <= ring_pos[tier];
      fresh_word <= ring_pos[tier][WORD_W-1:0] == '0;
    end
  end

  // Count the new masks and the lead-in masks after the first lead-in spectrum
  always_ff @(posedge clk) begin
    if (pass_valid[1]) begin
      pass_count <= PART_COUNT_W'($countones(pass_masks));
      lead_count <= LEAD_COUNT_W'($countones(recent[pass_tier][LEAD-1:1]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_valid <= '0;
    end else begin
      pass_valid <= {pass_valid[1], pass_start};
    end
  end

  // Write the pass into its word, then advance the tier. The word is read and written back, so
  // the masks before the pass stay, and a word that the pass starts takes the running count.
  // Positions and counts run on across history starts, so every word written since reset
  // agrees with the running count. A window that reaches before the history start, or before
  // the first pass after reset, belongs to a sample that the history limit flags anyway.
  always_ff @(posedge clk) begin
    logic [POS_W:0] next_pos;
    if (!rst_n) begin
      ring_pos <= '{default: '0};
      running  <= '{default: '0};
      recent   <= '{default: '0};
    end else if (pass_valid[2]) begin
      next_pos = (POS_W + 1)'(pass_pos) + (POS_W + 1)'(MAX_PART << 1 >> pass_shift);
      ring_pos[pass_tier] <= next_pos >= (POS_W + 1)'(RING_SPECTRA) ?
          POS_W'(next_pos - (POS_W + 1)'(RING_SPECTRA)) : POS_W'(next_pos);
      running[pass_tier] <= running[pass_tier] + CUMULATIVE_W'(pass_count);
      case (pass_shift)
        TIER_W'(1): recent[pass_tier] <= pass_masks[MAX_PART-1-:LEAD];
        TIER_W'(2): recent[pass_tier] <= pass_masks[LEAD-1:0];
        default: recent[pass_tier] <= {pass_masks[LEAD/2-1:0], recent[pass_tier][LEAD-1-:LEAD/2]};
      endcase
    end
  end

  // Keep the lead-in and the pass's masks, and the count up to the first lead-in sample
  always_ff @(posedge clk) begin
    if (pass_valid[2]) begin
      entering <= BLOCK_SPECTRA'({pass_masks, recent[pass_tier]});
      front_count <= running[pass_tier] - CUMULATIVE_W'(lead_count);
    end
  end

  always_comb begin
    ring_word_t merged;
    merged.preceding = fresh_word ? running[pass_tier] : ram_rdata.preceding;
    merged.masks = fresh_word ? '0 : ram_rdata.masks & ~({WORD_BITS{1'b1}} << pass_pos[WORD_W-1:0]);
    merged.masks |= WORD_BITS'(pass_masks) << pass_pos[WORD_W-1:0];
    ram_wdata = merged;
  end

  // Share the port: the pass reads and writes its word long before its first trial
  assign ram_en = pass_valid[1] || pass_valid[2] || setup_valid[1] || setup_valid[2];
  assign ram_we = pass_valid[2];
  assign pass_addr = ring_addr(pass_tier, RING_IDX_W'(pass_pos[POS_W-1:WORD_W]));
  assign ram_addr = pass_valid[1] || pass_valid[2] ? pass_addr :
      setup_valid[1] ? first_addr : second_addr;

  chl_ram_1p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_W)
  ) u_ring (
      .clk(clk),
      .en(ram_en),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Place the trial's window at the spectrum before its first one
  always_comb begin
    lead  = (POS_W + 1)'(trial_delay) + (POS_W + 1)'(LEAD + 1);
    start = $signed({2'b0, pass_pos}) - $signed({1'b0, lead});
    if (start < 0) start = start + (POS_W + 2)'(RING_SPECTRA);
    first_word = RING_IDX_W'(start[POS_W-1:WORD_W]);
  end

  always_ff @(posedge clk) begin
    if (trial_start) begin
      first_addr <= ring_addr(pass_tier, first_word);
      second_addr <= ring_addr(
          pass_tier, first_word == RING_IDX_W'(RING_WORDS - 1) ? '0 : first_word + 1'b1
      );
    end
  end

  // Take the count before the first word as it returns
  always_ff @(posedge clk) begin
    if (setup_valid[2]) first_preceding <= ram_rdata.preceding;
    first_before <= first_preceding;
  end

  // Count the window from the spectrum before the trial's first one
  chl_sb2_window #(
      .COUNT_BELOW(1'b1),
      .CHECK_LIVE (1'b0),
      .LEAVING_W  (OUTPUTS)
  ) u_window (
      .clk(clk),
      .rst_n(rst_n),
      .mask_frac(mask_frac),
      .trial_start(trial_start),
      .trial_delay(trial_delay),
      .trial_offset(start[WORD_W-1:0]),
      .trial_first_live(1'b1),
      .trial_second_live(1'b1),
      .setup_valid(setup_valid),
      .ring_rdata(ram_rdata.masks),
      .setup_base(COUNT_W'(front_count - first_before)),
      .entering(entering),
      .sample_valid(sample_valid),
      .sample_advance(sample_advance),
      .sample_time(sample_time),
      .sample_masked(sample_masked)
  );

endmodule
