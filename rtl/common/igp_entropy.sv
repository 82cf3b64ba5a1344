// Entropy port and share mask generator

module igp_entropy
  import igp_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    output logic                       o_ent_req,
    input  logic                       i_ent_ack,
    input  logic [               31:0] i_ent_data,
    input  logic [NUM_ENT_CLIENTS-1:0] i_req,
    output logic [NUM_ENT_CLIENTS-1:0] o_ack,
    output logic [               31:0] o_data,
    input  logic                       i_seed,
    output logic                       o_seed_done,
    input  logic                       i_mask_next,
    output logic [     PUF_WORD_W-1:0] o_mask,
    output logic                       o_busy,
    output logic                       o_fsm_err
);

  typedef enum int unsigned {
    E_IDLE      = 0,
    E_SEED_LOW  = 1,
    E_SEED_HIGH = 2
  } ent_state_e;
  localparam int unsigned NUM_E = 3;
  localparam logic [NUM_E-1:0] FSM_IDLE = NUM_E'(1) << E_IDLE;

  logic [NUM_E-1:0] fsm_r;
  logic [NUM_E-1:0] fsm_nxt;
  logic seed_done_r;
  logic seed_done_nxt;

  logic [NUM_ENT_CLIENTS-1:0] select;
  logic seeding;
  logic seed_select;
  logic transfer;
  logic seed_transfer;
  logic hold_r;
  logic hold_nxt;
  logic hold_seed_r;
  logic hold_seed_nxt;
  logic [NUM_ENT_CLIENTS-1:0] hold_select_r;
  logic [NUM_ENT_CLIENTS-1:0] hold_select_nxt;
  logic [31:0] hold_data_r;
  logic [31:0] hold_data_nxt;

  // Seeding state
  igp_flop #(
      .WIDTH      (NUM_E),
      .RESET_VALUE(FSM_IDLE)
  ) u_fsm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fsm_nxt),
      .o_q    (fsm_r)
  );

  assign seeding = fsm_r[E_SEED_LOW] || fsm_r[E_SEED_HIGH];

  // Pick the lowest requesting client, the seed draw last
  always_comb begin
    select = '0;
    for (int client = NUM_ENT_CLIENTS - 1; client >= 0; client--) begin
      if (i_req[client]) begin
        select = '0;
        select[client] = 1'b1;
      end
    end
  end

  assign seed_select = seeding && (i_req == '0);

  // Forward to the port. A clear withdraws the request in its own cycle, and a
  // captured word holds the request low until it has been handed on
  assign o_ent_req = !i_clear && !hold_r && ((|i_req) || seeding);
  assign transfer = o_ent_req && i_ent_ack;

  // Capture the port word, then hand it on in the next cycle. The port data would
  // otherwise run straight into the RS parity update and miss the slow corner
  always_comb begin
    hold_nxt = 1'b0;
    hold_seed_nxt = hold_seed_r;
    hold_select_nxt = hold_select_r;
    hold_data_nxt = hold_data_r;
    if (transfer) begin
      hold_nxt = 1'b1;
      hold_seed_nxt = seed_select;
      hold_select_nxt = seed_select ? '0 : select;
      hold_data_nxt = i_ent_data;
    end else if (hold_r || i_clear) begin
      hold_seed_nxt = 1'b0;
      hold_select_nxt = '0;
      hold_data_nxt = '0;
    end
    if (i_clear) begin
      hold_nxt = 1'b0;
      hold_seed_nxt = 1'b0;
      hold_select_nxt = '0;
      hold_data_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
      hold_seed_r <= 1'b0;
      hold_select_r <= '0;
      hold_data_r <= '0;
    end else begin
      hold_r <= hold_nxt;
      hold_seed_r <= hold_seed_nxt;
      hold_select_r <= hold_select_nxt;
      hold_data_r <= hold_data_nxt;
    end
  end

  assign seed_transfer = hold_r && hold_seed_r && !i_clear;
  assign o_ack = (hold_r && !i_clear) ? (hold_select_r & i_req) : '0;
  assign o_data = (o_ack != '0) ? hold_data_r : '0;

  // Step through the two seed words
  always_comb begin
    fsm_nxt = '0;
    if (fsm_r[E_IDLE]) begin
      if (i_seed) begin
        fsm_nxt[E_SEED_LOW] = 1'b1;
      end else begin
        fsm_nxt[E_IDLE] = 1'b1;
      end
    end
    if (fsm_r[E_SEED_LOW]) begin
      if (seed_transfer) begin
        fsm_nxt[E_SEED_HIGH] = 1'b1;
      end else begin
        fsm_nxt[E_SEED_LOW] = 1'b1;
      end
    end
    if (fsm_r[E_SEED_HIGH]) begin
      if (seed_transfer) begin
        fsm_nxt[E_IDLE] = 1'b1;
      end else begin
        fsm_nxt[E_SEED_HIGH] = 1'b1;
      end
    end
    if (i_clear) begin
      fsm_nxt = FSM_IDLE;
    end
  end

  assign seed_done_nxt = !i_clear && fsm_r[E_SEED_HIGH] && seed_transfer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seed_done_r <= 1'b0;
    end else begin
      seed_done_r <= seed_done_nxt;
    end
  end

  // Mask generator
  igp_mask_gen u_mask_gen (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_clear),
      .i_load     (seed_transfer),
      .i_load_high(fsm_r[E_SEED_HIGH]),
      .i_seed     (hold_data_r),
      .i_next     (i_mask_next),
      .o_mask     (o_mask)
  );

  // Outputs
  assign o_seed_done = seed_done_r;
  assign o_busy = (|i_req) || seeding || seed_done_r || hold_r;
  assign o_fsm_err = !$onehot(fsm_r);

`ifndef SYNTHESIS
  // Antecedents that span an edge also check the reset, because a reset held low for one
  // edge only has risen again before the assertions run at that edge

  // One transfer per cycle, to one client or the seed
  a_ack_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ack));

  a_ack_to_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ack & ~i_req) == '0);

  a_ack_after_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && (o_ack != '0) |-> $past(transfer));
  a_no_req_while_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r |-> !o_ent_req);

  // The engine draws alone, after the keystream seed of its command
  a_engine_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[EC_PKA] |-> ((i_req & ~(NUM_ENT_CLIENTS'(1) << EC_PKA)) == '0) && !seeding);

  // A seed is asked for only while none is being drawn
  a_seed_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_seed && !i_clear) |-> fsm_r[E_IDLE]);

  // Seed done is one pulse after the second seed word
  a_seed_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_seed_done |=> !o_seed_done);
`endif

endmodule
