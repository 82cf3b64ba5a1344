// Igil-PUF top-level testbench classes

`timescale 1ns / 1ps

package igp_tb_pkg;
  import igp_pkg::*;

  localparam logic [1:0] HTRANS_IDLE = 2'b00;
  localparam logic [1:0] HTRANS_BUSY = 2'b01;
  localparam logic [1:0] HTRANS_NONSEQ = 2'b10;
  localparam logic [1:0] HTRANS_SEQ = 2'b11;
  localparam logic [2:0] HBURST_INCR8 = 3'b101;
  localparam logic [2:0] HBURST_INCR16 = 3'b111;
  localparam int unsigned CELLS = PUF_WORDS * PUF_WORD_W;

  `include "igp_tb_check.svh"
  `include "igp_tb_util.svh"
  `include "igp_apb_driver.svh"
  `include "igp_puf_model.svh"
  `include "igp_ro_model.svh"
  `include "igp_nvm_model.svh"
  `include "igp_entropy_source.svh"
  `include "igp_engine.svh"
  `include "igp_env.svh"
  `include "igp_top_test.svh"

endpackage
