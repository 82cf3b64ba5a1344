// Dispatcher cover points

module igp_cover_dispatch
  import igp_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           i_zeroize_start,
    input logic    [22:0] i_step,
    input logic           i_gmd_busy,
    input logic           i_cmd_active,
    input opcode_e        i_opcode,
    input logic           i_ro_enroll_read_end
);

  typedef enum int unsigned {
    K_ENROLL      = 0,
    K_RECONSTRUCT = 1,
    K_DERIVE      = 2,
    K_LOCK        = 3
  } kind_e;
  localparam int unsigned NUM_K = 4;

  // Step flags in port order: idle, enroll draw, seed, read, KDF, header, digest,
  // HMAC, tag, store, reconstruct draw, seed, read, fetch, level-1 pass, level-1
  // GMD, level-2 pass, level-2 GMD, KDF, HMAC, check, derive check, derive run
  logic [4:0] step;
  logic [NUM_K-1:0] running;

  always_comb begin
    step = 5'd31;
    for (int unsigned i = 0; i < 23; i++) begin
      if (i_step[i]) begin
        step = 5'(i);
      end
    end
  end

  assign running = {4{i_rst_n && i_cmd_active}} & {
    i_opcode == OP_LOCK,
    i_opcode == OP_DERIVE,
    i_opcode == OP_RECONSTRUCT,
    i_opcode == OP_ENROLL
  };

  // Take every point into flops of its own, which read the bound signals before the
  // edge updates them. Nothing is counted at the first edge, before the flops hold
  // defined values.
  logic armed_r = 1'b0;
  logic zeroize_r;
  logic [4:0] step_r;
  logic mid_decode_r;
  logic ro_enroll_read_end_r;
  logic [NUM_K-1:0] running_r;
  logic [NUM_K-1:0] reset_in_r;

  always_ff @(posedge i_clk) begin
    armed_r <= 1'b1;
    zeroize_r <= i_rst_n && i_zeroize_start;
    step_r <= step;
    mid_decode_r <= i_rst_n && i_zeroize_start && (i_step[15] || i_step[17]) && i_gmd_busy;
    ro_enroll_read_end_r <= i_rst_n && i_ro_enroll_read_end;
    running_r <= running;
    reset_in_r <= i_rst_n ? '0 : running_r;
  end

  covergroup zeroize_cg @(posedge i_clk);
    step: coverpoint step_r iff (armed_r && zeroize_r) {
      bins idle = {5'd0};
      bins enroll_draw = {5'd1};
      bins enroll_seed = {5'd2};
      bins enroll_read = {5'd3};
      bins enroll_kdf = {5'd4};
      bins enroll_header = {5'd5};
      bins enroll_digest = {5'd6};
      bins enroll_hmac = {5'd7};
      bins enroll_tag = {5'd8};
      bins enroll_store = {5'd9};
      bins reconstruct_draw = {5'd10};
      bins reconstruct_seed = {5'd11};
      bins reconstruct_read = {5'd12};
      bins reconstruct_fetch = {5'd13};
      bins reconstruct_pass1 = {5'd14};
      bins reconstruct_gmd1 = {5'd15};
      bins reconstruct_pass2 = {5'd16};
      bins reconstruct_gmd2 = {5'd17};
      bins reconstruct_kdf = {5'd18};
      bins reconstruct_hmac = {5'd19};
      bins reconstruct_check = {5'd20};
      bins derive_check = {5'd21};
      bins derive_run = {5'd22};
    }
  endgroup

  zeroize_cg zeroize_points = new();

  // Zeroize while the GMD trials run
  c_zeroize_mid_decode :
  cover property (@(posedge i_clk) armed_r && mid_decode_r);

  // An RO enroll goes to the majority pass after its one readout
  c_ro_enroll_dispatch :
  cover property (@(posedge i_clk) armed_r && ro_enroll_read_end_r);

  // A reset that ends each command before its result
  c_reset_in_enroll :
  cover property (@(posedge i_clk) armed_r && reset_in_r[K_ENROLL]);

  c_reset_in_reconstruct :
  cover property (@(posedge i_clk) armed_r && reset_in_r[K_RECONSTRUCT]);

  c_reset_in_derive :
  cover property (@(posedge i_clk) armed_r && reset_in_r[K_DERIVE]);

  c_reset_in_lock :
  cover property (@(posedge i_clk) armed_r && reset_in_r[K_LOCK]);

endmodule
