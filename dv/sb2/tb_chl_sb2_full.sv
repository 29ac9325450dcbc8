// Stage-2 full-size cycle count

module tb_chl_sb2_full;

  tb_chl_sb2 #(
      .NUM_CHANNELS(1024),
      .NUM_COARSE(64),
      .FULL_RUN(1'b1)
  ) u_tb ();

endmodule
