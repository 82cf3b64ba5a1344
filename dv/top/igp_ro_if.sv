// Ring-oscillator array and power switch signals

interface igp_ro_if (
    input logic clk
);
  logic        pwr_req;
  logic        pwr_ack;
  logic [7:0]  group;
  logic        run;
  logic        cs;
  logic [4:0]  pair;
  logic [31:0] rdata;
endinterface
