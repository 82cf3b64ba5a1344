// Work RAM SRAM macro simulation model

module RM_IHPSG13_1P_256x64_c2_bm_bist #(
    localparam int unsigned ROWS   = 256,
    localparam int unsigned ADDR_W = 8,
    localparam int unsigned DATA_W = 64
) (
    input  logic              A_CLK,
    input  logic              A_MEN,
    input  logic              A_WEN,
    input  logic              A_REN,
    input  logic [ADDR_W-1:0] A_ADDR,
    input  logic [DATA_W-1:0] A_DIN,
    input  logic              A_DLY,
    output logic [DATA_W-1:0] A_DOUT,
    input  logic [DATA_W-1:0] A_BM,
    // The BIST port is checked idle but not modelled
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              A_BIST_CLK,
    input  logic              A_BIST_EN,
    input  logic              A_BIST_MEN,
    input  logic              A_BIST_WEN,
    input  logic              A_BIST_REN,
    input  logic [ADDR_W-1:0] A_BIST_ADDR,
    input  logic [DATA_W-1:0] A_BIST_DIN,
    input  logic [DATA_W-1:0] A_BIST_BM
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [DATA_W-1:0] mem[ROWS];
  logic [DATA_W-1:0] dout_r;
  logic [DATA_W-1:0] merged;
  logic functional;

  // Fill the array with random rows on request, as after a real power-up. The
  // array is left unknown otherwise.
  initial begin
    if ($test$plusargs("igp_ram_random")) begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        mem[row] = {$urandom(), $urandom()};
      end
    end
  end

  // Merge the write data under the bit mask
  assign merged = (mem[A_ADDR] & ~A_BM) | (A_DIN & A_BM);

  // Use the functional port only while BIST mode is off. The BIST port itself is
  // not modelled, because the assertions below keep it idle.
  assign functional = (A_BIST_EN === 1'b0);

  // Apply the operation table. A_DOUT changes only on a read or a write-through
  // and holds its value through writes and idle cycles.
  always @(posedge A_CLK) begin
    if (functional && A_MEN === 1'b1) begin
      if (A_WEN === 1'b1) begin
        mem[A_ADDR] <= merged;
        if (A_REN === 1'b1) begin
          dout_r <= merged;
        end else if (A_REN !== 1'b0) begin
          dout_r <= 'x;
        end
      end else if (A_WEN === 1'b0) begin
        if (A_REN === 1'b1) begin
          dout_r <= mem[A_ADDR];
        end else if (A_REN !== 1'b0) begin
          dout_r <= 'x;
        end
      end else begin
        corrupt();
      end
    end else if (functional && A_MEN !== 1'b0) begin
      if (A_WEN !== 1'b0) begin
        corrupt();
      end else if (A_REN !== 1'b0) begin
        dout_r <= 'x;
      end
    end
  end

  // Make the output and the addressed row unknown after an access with an unknown
  // enable. An unknown address spoils every row.
  task automatic corrupt();
    dout_r <= 'x;
    if ($isunknown(A_ADDR)) begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        mem[row] <= 'x;
      end
    end else begin
      mem[A_ADDR] <= 'x;
    end
  endtask

  assign A_DOUT = dout_r;

  // Count every broken rule, so the testbench can report them in its verdict
  int unsigned rule_failures;

  initial begin
    rule_failures = 0;
  end

  function automatic void flag(string message);
    rule_failures++;
    $error("SRAM macro: %s", message);
  endfunction

  // Delay select at its recommended setting
  a_dly_high :
  assert property (@(posedge A_CLK) A_DLY === 1'b1)
  else flag($sformatf("A_DLY is %b, the macro must have it tied to 1", A_DLY));

  // BIST port idle
  a_bist_off :
  assert property (@(posedge A_CLK) A_BIST_EN === 1'b0)
  else flag($sformatf("A_BIST_EN is %b, BIST mode must stay off", A_BIST_EN));

  a_bist_enables_low :
  assert property (@(posedge A_CLK) {A_BIST_MEN, A_BIST_WEN, A_BIST_REN} === 3'b000)
  else
    flag($sformatf(
         "BIST enables MEN/WEN/REN are %b%b%b, they must be tied low",
         A_BIST_MEN,
         A_BIST_WEN,
         A_BIST_REN
         ));

  // Known controls and address while the macro is enabled
  a_controls_known :
  assert property (@(posedge A_CLK) A_MEN === 1'b1 |-> !$isunknown({A_WEN, A_REN, A_ADDR}))
  else
    flag($sformatf(
         "unknown control while A_MEN is high: WEN %b REN %b ADDR %h", A_WEN, A_REN, A_ADDR));

  a_mask_known :
  assert property (@(posedge A_CLK) (A_MEN === 1'b1 && A_WEN === 1'b1) |-> !$isunknown(A_BM))
  else flag($sformatf("unknown bit mask in a write: %h", A_BM));

  // Address inside the array
  a_addr_range :
  assert property (@(posedge A_CLK) (A_MEN === 1'b1 && (A_WEN === 1'b1 || A_REN === 1'b1)) |->
      ({1'b0, A_ADDR} < (ADDR_W + 1)'(ROWS)))
  else flag($sformatf("address %h outside the %0d rows", A_ADDR, ROWS));

  // Flag a write-through, which the model carries out as the datasheet describes.
  // The work RAM wrapper splits every access into a read or a write, so both
  // enables together mean a broken port mapping.
  a_no_write_through :
  assert property (@(posedge A_CLK) A_MEN === 1'b1 |-> !(A_WEN === 1'b1 && A_REN === 1'b1))
  else flag($sformatf("write-through at address %h, the wrapper never asks for one", A_ADDR));

endmodule
