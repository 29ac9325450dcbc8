// Normalizer with the channel mask read of the top

module chl_norm_unit
  import chl_pkg::*;
#(
    parameter  int NUM_CHANNELS  = 1024,
    localparam int CHMASK_ADDR_W = GROUP_W,
    localparam int CHMASK_DATA_W = GROUP_CHANNELS
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,
    chl_spec_if.sink spec_in,
    chl_norm_if.source norm_out,

    // Channel mask read
    output logic chmask_rd_en,
    output logic chmask_rd_bank,
    output logic [CHMASK_ADDR_W-1:0] chmask_rd_addr,
    input logic [CHMASK_DATA_W-1:0] chmask_rd_data,

    output logic [NUM_EVENTS-1:0] events,
    output logic fill_tile
);

  // Table read interface
  chl_tbl_rd_if #(
      .ADDR_W(CHMASK_ADDR_W),
      .DATA_W(CHMASK_DATA_W)
  ) chmask_rd ();

  // Flatten the read
  assign chmask_rd_en   = chmask_rd.en;
  assign chmask_rd_bank = chmask_rd.bank;
  assign chmask_rd_addr = chmask_rd.addr;
  assign chmask_rd.data = chmask_rd_data;

  chl_norm #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_norm (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .spec_in(spec_in),
      .norm_out(norm_out),
      .chmask_rd(chmask_rd),
      .events(events),
      .fill_tile(fill_tile)
  );

endmodule
