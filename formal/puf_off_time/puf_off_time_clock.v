// Ungated clock of the PUF off-time proof. With multiclock on, every solver step is
// one phase of this clock, so a clock cycle takes two steps.

module puf_off_time_clock (
    output reg o_clk
);

  initial o_clk = 1'b0;

  always @($global_clock) o_clk <= !o_clk;

endmodule
