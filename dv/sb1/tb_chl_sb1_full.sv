// Stage-1 full-size cycle count

module tb_chl_sb1_full;

  tb_chl_sb1 #(
      .NUM_CHANNELS(1024),
      .NUM_COARSE(64),
      .FULL_RUN(1'b1)
  ) u_tb ();

endmodule
