// Ring-oscillator array and power switch signals

interface igp_ro_if (
    input logic clk
);
  logic        pwr_req;
  logic        pwr_ack;
  // High while the model drives an acknowledge that the block did not ask for
  logic        ack_free;
  logic [7:0]  group;
  logic        run;
  logic        cs;
  logic [4:0]  pair;
  logic [31:0] rdata;
endinterface
