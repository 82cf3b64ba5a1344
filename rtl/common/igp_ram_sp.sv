// Work RAM macro wrapper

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

`ifdef IGP_SRAM_MACRO

  // Keep the BIST port idle, and tie the delay select high as the macro requires
  RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
      .A_CLK      (i_clk),
      .A_MEN      (i_req),
      .A_WEN      (i_req & i_we),
      .A_REN      (i_req & ~i_we),
      .A_ADDR     (i_addr),
      .A_DIN      (i_wdata),
      .A_DLY      (1'b1),
      .A_DOUT     (o_rdata),
      .A_BM       (i_wmask),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0)
  );

`else

  logic [WRAM_DATA_W-1:0] mem[WRAM_ROWS];
  logic [WRAM_DATA_W-1:0] rdata_r;

`ifndef SYNTHESIS
  // Fill the array with random rows on request, as after a real power-up
  initial begin
    if ($test$plusargs("igp_ram_random")) begin
      for (int unsigned row = 0; row < WRAM_ROWS; row++) begin
        mem[row] = {$urandom(), $urandom()};
      end
    end
  end
`endif

  // Write under the bit mask. The array is a plain process because the power-up
  // fill above also writes it.
  always @(posedge i_clk) begin
    if (i_req && i_we) begin
      mem[i_addr] <= (mem[i_addr] & ~i_wmask) | (i_wdata & i_wmask);
    end
  end

  // Read into the output register
  always_ff @(posedge i_clk) begin
    if (i_req && !i_we) begin
      rdata_r <= mem[i_addr];
    end
  end

  assign o_rdata = rdata_r;

`endif

endmodule
