// Alert cover points

module igp_cover_alert (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [3:0] i_recov_event,
    input logic       i_fsm_err,
    input logic       i_fsm_mismatch
);

  c_recov_power :
  cover property (@(posedge i_clk) i_rst_n && i_recov_event[0]);

  c_recov_health :
  cover property (@(posedge i_clk) i_rst_n && i_recov_event[1]);

  c_recov_bus :
  cover property (@(posedge i_clk) i_rst_n && i_recov_event[2]);

  c_recov_sideload :
  cover property (@(posedge i_clk) i_rst_n && i_recov_event[3]);

  c_fatal_fsm :
  cover property (@(posedge i_clk) i_rst_n && i_fsm_err);

  c_fatal_mismatch :
  cover property (@(posedge i_clk) i_rst_n && i_fsm_mismatch);

endmodule
