// Ring-oscillator front end testbench, small array

module tb_igp_puf_ro_small ();

  tb_igp_puf_ro #(
      .GROUPS(4),
      .PAIRS (8)
  ) u_tb ();

endmodule
