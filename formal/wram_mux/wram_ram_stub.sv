// Work RAM array stand-in

// Stands in for the macro wrapper so the proof sees the port without the 256 rows.
// Read data is free.
module igp_ram_sp
  import igp_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_req,
    input  logic                   i_we,
    input  logic [WRAM_ADDR_W-1:0] i_addr,
    input  logic [WRAM_DATA_W-1:0] i_wdata,
    input  logic [WRAM_DATA_W-1:0] i_wmask,
    output logic [WRAM_DATA_W-1:0] o_rdata
);

  (* anyseq *) logic [WRAM_DATA_W-1:0] rdata;
  assign o_rdata = rdata;

endmodule
