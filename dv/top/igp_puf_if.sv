// PUF SRAM and power switch signals

interface igp_puf_if (
    input logic clk
);
  logic        cs;
  logic        we;
  logic [7:0]  addr;
  logic [31:0] wdata;
  logic [31:0] rdata;
  logic        pwr_req;
  logic        pwr_ack;
  // High while the model drives an acknowledge that the block did not ask for
  logic        ack_free;
endinterface
