// Short engine program for the timing cover

module igp_pka_rom
  import igp_pkg::*;
  import igp_pka_pkg::*;
(
    input  logic       [PC_W-1:0] i_pc,
    output pka_instr_t            o_instr
);

  always_comb begin
    o_instr = '0;
    case (i_pc)
      // Compare two hash rows
      9'd0: begin
        o_instr.op   = PO_CMP;
        o_instr.src1 = EL_CD1;
        o_instr.src2 = EL_CD2;
        o_instr.aux  = ELEMENT_W'(CK_D);
      end

      // Run a ladder of swaps
      9'd1: begin
        o_instr.op  = PO_LOOP;
        o_instr.aux = LOOP_LADDER;
      end
      9'd2: begin
        o_instr.op    = PO_SEL;
        o_instr.dst   = 6'd44;
        o_instr.src1  = 6'd38;
        o_instr.src2  = 6'd41;
        o_instr.shift = 1'b1;
      end
      9'd3: begin
        o_instr.op       = PO_SEL;
        o_instr.dst      = 6'd38;
        o_instr.src1     = 6'd52;
        o_instr.src2     = 6'd48;
        o_instr.record   = 1'b1;
        o_instr.loop_end = 1'b1;
      end

      // Skip a step of the other command, test for a retry and load the output
      9'd4: begin
        o_instr.op       = PO_CODE;
        o_instr.aux      = ELEMENT_W'(CK_K);
        o_instr.key_only = 1'b1;
      end
      9'd5: begin
        o_instr.op      = PO_TST;
        o_instr.src1    = 6'd55;
        o_instr.retry   = 1'b1;
        o_instr.modulus = MODULUS_N;
      end
      9'd6: begin
        o_instr.op   = PO_OUT;
        o_instr.src1 = 6'd55;
        o_instr.src2 = 6'd56;
      end
      default: begin
      end
    endcase
  end

endmodule
