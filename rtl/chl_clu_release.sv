// Candidate queue and release

module chl_clu_release
  import chl_pkg::*;
#(
    localparam int QUEUE_W = $clog2(CAND_QUEUE_DEPTH),
    localparam int BLOCK_HITS_W = 20
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic write_valid,
    input logic [QUEUE_W-1:0] write_addr,
    input cand_t write_cand,
    input logic pending_valid,
    input logic [QUEUE_W:0] pending_count,
    input logic pending_storm,
    input logic pending_overflow,
    input logic pending_fault,
    input logic [INDEX_W-1:0] pending_index,
    input logic [TIER_W-1:0] pending_tier,
    input logic [BLOCK_HITS_W-1:0] pending_hits,
    output logic hand_over,
    output logic [QUEUE_W-1:0] wr_ptr,
    output logic [QUEUE_W:0] queue_level,
    output logic skip,
    chl_cand_if.source cand_out,
    output logic release_block,
    output logic release_storm,
    output logic [INDEX_W-1:0] release_index,
    output logic [TIER_W-1:0] release_tier,
    output logic record_sent
);

  localparam int CAND_W = $bits(cand_t);
  localparam int HITS_W = 16;
  localparam int FLAG_TIER = 5;

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_READ,
    OUT_SEND,
    OUT_VETO
  } out_state_e;

  logic [QUEUE_W-1:0] rd_ptr;
  logic rd_en;
  logic [QUEUE_W:0] active_count;
  logic pop;
  logic [CAND_W-1:0] rd_data;
  cand_t queued;
  out_state_e out_state;
  logic active_fault;
  logic active_storm;
  logic [QUEUE_W:0] sent;
  logic out_valid;
  cand_t out_cand;

  // Queue the records of closed clusters
  chl_ram_1w1r #(
      .DEPTH(CAND_QUEUE_DEPTH),
      .WIDTH(CAND_W)
  ) u_queue (
      .clk(clk),
      .wr_en(write_valid),
      .wr_addr(write_addr),
      .wr_data(write_cand),
      .rd_en(rd_en),
      .rd_addr(rd_ptr),
      .rd_data(rd_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      queue_level <= '0;
    end else begin
      if (push) wr_ptr <= wr_ptr + 1'b1;
      if (pop) rd_ptr <= rd_ptr + 1'b1;
      else if (skip) rd_ptr <= rd_ptr + QUEUE_W'(active_count);
      queue_level <= queue_level + (QUEUE_W + 1)'(push) - (pop ? (QUEUE_W + 1)'(1) : '0) -
          (skip ? active_count : '0);
    end
  end

  // Release blocks in order
  assign hand_over = pending_valid && out_state == OUT_IDLE;
  assign rd_en = out_state == OUT_READ;
  assign pop = out_state == OUT_SEND && out_valid && cand_out.ready;
  assign skip = out_state == OUT_VETO && out_valid && cand_out.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_state <= OUT_IDLE;
      out_valid <= 1'b0;
      release_block <= 1'b0;
      sent <= '0;
    end else begin
      release_block <= 1'b0;
      unique case (out_state)
        OUT_IDLE: begin
          sent <= '0;
          if (hand_over) begin
            if (pending_storm || pending_overflow) begin
              out_valid <= 1'b1;
              out_state <= OUT_VETO;
            end else if (pending_count != '0) begin
              out_state <= OUT_READ;
            end else begin
              release_block <= 1'b1;
            end
          end
        end
        OUT_READ: out_state <= OUT_SEND;
        OUT_SEND: begin
          if (!out_valid) out_valid <= 1'b1;
          else if (cand_out.ready) begin
            out_valid <= 1'b0;
            sent <= sent + 1'b1;
            if (sent + 1'b1 == active_count) begin
              release_block <= 1'b1;
              out_state <= OUT_IDLE;
            end else begin
              out_state <= OUT_READ;
            end
          end
        end
        OUT_VETO: begin
          if (cand_out.ready) begin
            out_valid <= 1'b0;
            release_block <= 1'b1;
            out_state <= OUT_IDLE;
          end
        end
        default:  out_state <= OUT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (hand_over) begin
      active_count  <= pending_count;
      active_fault  <= pending_fault;
      active_storm  <= pending_storm;
      release_index <= pending_index;
      release_tier  <= pending_tier;
    end
    if (out_state == OUT_SEND && !out_valid) begin
      out_cand <= queued;
      out_cand.flags[CAND_FLAG_FAULT] <= queued.flags[CAND_FLAG_FAULT] || active_fault;
    end else if (hand_over) begin
      out_cand <= '0;
      out_cand.peak_index <= pending_index;
      out_cand.flags[CAND_FLAG_VETO] <= 1'b1;
      out_cand.flags[CAND_FLAG_FAULT] <= pending_fault;
      out_cand.flags[CAND_FLAG_STORM] <= pending_storm;
      out_cand.flags[CAND_FLAG_OVERFLOW] <= pending_overflow;
      out_cand.flags[FLAG_TIER+:TIER_W] <= pending_tier;
      out_cand.hits <= pending_hits > BLOCK_HITS_W'(16'hFFFF) ? 16'hFFFF : HITS_W'(pending_hits);
    end
  end

  // Note each record that leaves, for the tier counters
  assign record_sent = pop || skip;

  // Tell the boxcar search which released block was vetoed for a storm
  assign release_storm = release_block && active_storm;

  assign queued = rd_data;
  assign cand_out.valid = out_valid;
  assign cand_out.cand = out_cand;

endmodule
