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

  // Figures of the interface specification that the checks use. The window length
  // is read from the specification's own sentence by the case generator, so it has
  // one source, and igp_spec holds it once the test has loaded its expected values.
  localparam int unsigned SPEC_WINDOW_COUNT_BITS = 12;
  localparam int unsigned SPEC_WINDOW_LIMIT = 6000;
  localparam int unsigned SPEC_PUF_WORDS = 94;
  localparam int unsigned SPEC_RO_GROUPS = 94;
  localparam int unsigned SPEC_BLOCKS = 47;
  localparam int unsigned SPEC_LEVELS = 2;
  localparam int unsigned SPEC_TRIALS = 5;
  localparam int unsigned SPEC_FEED_TRANSFERS = SPEC_LEVELS * SPEC_BLOCKS;
  localparam int unsigned SPEC_RECORD_WORDS = 296;
  localparam int unsigned SPEC_RECORD_ROWS = SPEC_RECORD_WORDS / 2;
  localparam int unsigned SPEC_SHARE_ROWS_END = SPEC_RECORD_ROWS + 2 * SPEC_BLOCKS;
  localparam int unsigned SPEC_WRAM_ROWS = 256;
  localparam int unsigned CELLS = SPEC_PUF_WORDS * PUF_WORD_W;

  class igp_spec;
    static int unsigned window_cycles = 0;
  endclass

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
