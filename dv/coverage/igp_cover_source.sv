// Record source cover points

module igp_cover_source (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_header_check,
    input logic i_ro_selected,
    input logic i_sram_header,
    input logic i_ro_header
);

  // Flops of their own read the bound signals before the edge updates them. Nothing
  // is counted at the first edge, before the flops hold defined values.
  logic armed_r = 1'b0;
  logic sram_on_ro_r;
  logic ro_on_sram_r;

  always_ff @(posedge i_clk) begin
    armed_r <= 1'b1;
    sram_on_ro_r <= i_rst_n && i_header_check && i_ro_selected && i_sram_header;
    ro_on_sram_r <= i_rst_n && i_header_check && !i_ro_selected && i_ro_header;
  end

  // A fetched record of the other source fails its header check
  c_header_sram_on_ro :
  cover property (@(posedge i_clk) armed_r && sram_on_ro_r);

  c_header_ro_on_sram :
  cover property (@(posedge i_clk) armed_r && ro_on_sram_r);

endmodule
