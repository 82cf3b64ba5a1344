// GMD sequencer testbench with four trials, so level 1 can fail

module tb_igp_gmd_four ();

  tb_igp_gmd #(
      .TRIALS    (4),
      .ERASE_STEP(2)
  ) u_tb ();

endmodule
