// Public-key engine testbench

module tb_igp_pka;
  import igp_pkg::*;

  // Case record, 64-bit words
  localparam int unsigned CASE_WORDS = 160;
  localparam int unsigned MAX_CASES = 96;
  localparam logic [63:0] MAGIC = 64'h6967_7050_4b41_0001;
  localparam int unsigned W_MAGIC = 0;
  localparam int unsigned W_HEAD = 1;
  localparam int unsigned W_FAULT = 2;
  localparam int unsigned W_MASK = 3;
  localparam int unsigned W_VALUE = 4;
  localparam int unsigned W_TIMING = 5;
  localparam int unsigned W_ENTROPY = 6;
  localparam int unsigned W_MEASURE = 24;
  localparam int unsigned W_LABEL = 28;
  localparam int unsigned W_FEED_D1 = 32;
  localparam int unsigned W_FEED_D2 = 38;
  localparam int unsigned W_FEED_E = 44;
  localparam int unsigned W_FEED_K1 = 48;
  localparam int unsigned W_FEED_K2 = 54;
  localparam int unsigned W_FEED_MEASURE = 60;
  localparam int unsigned W_SOURCE_D = 64;
  localparam int unsigned W_SOURCE_E = 68;
  localparam int unsigned W_SOURCE_K = 76;
  localparam int unsigned W_SOURCE_MEASURE = 88;
  localparam int unsigned W_OUT = 96;
  localparam int unsigned W_SECRET = 104;
  localparam int unsigned SECRET_WORDS = 32;
  localparam int unsigned W_FORCE = 136;

  localparam logic [7:0] KIND_KEY = 8'd0;
  localparam logic [7:0] KIND_SIGN = 8'd1;
  localparam logic [7:0] KIND_MEASURE = 8'd2;
  localparam logic [7:0] KIND_END = 8'hff;
  localparam int unsigned NUM_KINDS = 2;

  localparam int unsigned FLAG_TRACE_REF = 0;
  localparam int unsigned FLAG_TRACE_CMP = 1;
  localparam int unsigned FLAG_STALL = 2;
  localparam int unsigned FLAG_MUL_BUSY = 3;

  localparam logic [7:0] FAULT_NONE = 8'd0;
  localparam logic [7:0] FAULT_RAM = 8'd1;
  localparam logic [7:0] FAULT_REG = 8'd2;
  localparam logic [7:0] FAULT_SWAP = 8'd3;
  localparam logic [7:0] FAULT_BASE = 8'd4;
  localparam logic [7:0] FAULT_RDATA = 8'd5;
  localparam logic [7:0] FAULT_ADDR = 8'd6;
  localparam logic [7:0] FAULT_ZEROIZE = 8'd7;
  localparam logic [7:0] FAULT_CLEAR = 8'd8;
  localparam logic [7:0] FAULT_OUTSRC = 8'd9;
  localparam logic [7:0] FAULT_SCALAR = 8'd10;
  localparam logic [7:0] FAULT_ZERO = 8'd11;
  localparam int unsigned NO_RELEASE = 16'hffff;
  localparam int unsigned PC_OUT_LOAD = 16'hfffe;
  localparam int unsigned PC_AFTER_OUT_LOAD = 16'hfffd;

  localparam logic [3:0] OUT_EXACT = 4'd0;

  // Keccak unit timing as the engine sees it: the vault's four root lanes ahead of a
  // derive's tail, and one permutation of 24 six-cycle rounds before the output lanes
  localparam int unsigned VAULT_LANES = 4;
  localparam int unsigned PERM_CYCLES = 24 * 6;
  localparam int unsigned STEP_GAP = 3;

  localparam int unsigned DRAW_TIMEOUT = 20000;
  localparam int unsigned HASH_TIMEOUT = 5000;
  localparam int unsigned RUN_TIMEOUT = 2600000;
  localparam int unsigned WIPE_TIMEOUT = 2000;
  localparam int unsigned COMMAND_BUDGET = 2500000;
  localparam int unsigned ABORT_WATCH = 64;

  logic [63:0] case_mem[MAX_CASES*CASE_WORDS];

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic zeroize = 1'b0;
  logic start = 1'b0;
  pka_step_e step = PKA_DRAW;
  logic sign = 1'b0;
  pka_hash_e hash = PH_D1;
  logic done;
  unit_status_e status;
  logic [NUM_PKA_CHECKS-1:0][1:0] codes;
  logic busy;
  logic [MEASURE_W-1:0] measure = '0;
  logic [LABEL_W-1:0] label = '0;
  logic lane_valid;
  logic [LANE_W-1:0] lane;
  logic lane_last;
  logic lane_ready = 1'b0;
  logic out_valid = 1'b0;
  logic [LANE_W-1:0] out_a = '0;
  logic [LANE_W-1:0] out_b = '0;
  logic measure_valid;
  logic [LANE_W-1:0] measure_lane;
  logic ent_req;
  logic ent_ack = 1'b0;
  logic [31:0] ent_data = '0;
  logic pka_wram_req;
  logic pka_wram_we;
  logic [WRAM_ADDR_W-1:0] pka_wram_addr;
  logic [WRAM_DATA_W-1:0] pka_wram_wdata;
  logic [WRAM_DATA_W-1:0] pka_wram_wmask;
  logic pka_wram_gnt;
  logic [WRAM_DATA_W-1:0] pka_wram_rdata;
  logic [OUT_W-1:0] out;
  logic fsm_err;
  logic clk_req;

  // Work RAM, the engine on its own client port
  logic range_wipe = 1'b0;
  logic range_busy;
  logic range_done;
  logic wipe_busy;
  logic wram_busy;
  logic wram_fsm_err;
  logic [NUM_WRAM_CLIENTS-1:0] wram_req;
  logic [NUM_WRAM_CLIENTS-1:0] wram_we;
  logic [NUM_WRAM_CLIENTS-1:0][WRAM_ADDR_W-1:0] wram_addr;
  logic [NUM_WRAM_CLIENTS-1:0][WRAM_DATA_W-1:0] wram_wdata;
  logic [NUM_WRAM_CLIENTS-1:0][WRAM_DATA_W-1:0] wram_wmask;
  logic [NUM_WRAM_CLIENTS-1:0] wram_gnt;
  logic [WRAM_DATA_W-1:0] wram_rdata;

  // Fault of the current case, fired in the run step when the program enters pc
  // fault_pc (or the output load's, learned from the first run of the kind) for the
  // fault_entry-th time, reaches sequencer phase fault_phase - 1 in
  // it (any phase if fault_phase is zero) and fault_delay cycles have passed, and
  // lifted when the program next enters fault_release. A row address fault replaces
  // row fault_from by fault_to, a read data fault flips every word read, and a zero
  // fault clears the element at fault_index and, if it is not zero, at fault_from.
  logic [7:0] fault_kind = FAULT_NONE;
  int unsigned fault_pc = 0;
  int unsigned fault_entry = 0;
  int unsigned fault_delay = 0;
  int unsigned fault_release = 0;
  int unsigned fault_index = 0;
  logic [WRAM_ADDR_W-1:0] fault_from = '0;
  logic [WRAM_ADDR_W-1:0] fault_to = '0;
  logic [63:0] fault_mask = '0;
  logic [OUT_W-1:0] fault_force = '0;
  int unsigned fault_phase = 0;
  bit fault_in_phase = 1'b0;
  int unsigned fault_entries = 0;
  int unsigned fault_waited = 0;
  bit fault_fired = 1'b0;
  bit fault_held = 1'b0;
  bit abort_mul_busy = 1'b0;
  logic [8:0] pc_before = '0;
  logic addr_force = 1'b0;
  logic [WRAM_DATA_W-1:0] rdata_flip = '0;

  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  always #5 clk = ~clk;

  igp_pka u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_clear        (clear),
      .i_zeroize      (zeroize),
      .i_start        (start),
      .i_step         (step),
      .i_sign         (sign),
      .i_hash         (hash),
      .o_done         (done),
      .o_status       (status),
      .o_codes        (codes),
      .o_busy         (busy),
      .i_measure      (measure),
      .i_label        (label),
      .o_lane_valid   (lane_valid),
      .o_lane         (lane),
      .o_lane_last    (lane_last),
      .i_lane_ready   (lane_ready),
      .i_out_valid    (out_valid),
      .i_out_a        (out_a),
      .i_out_b        (out_b),
      .o_measure_valid(measure_valid),
      .o_measure_lane (measure_lane),
      .o_ent_req      (ent_req),
      .i_ent_ack      (ent_ack),
      .i_ent_data     (ent_data),
      .o_wram_req     (pka_wram_req),
      .o_wram_we      (pka_wram_we),
      .o_wram_addr    (pka_wram_addr),
      .o_wram_wdata   (pka_wram_wdata),
      .o_wram_wmask   (pka_wram_wmask),
      .i_wram_gnt     (pka_wram_gnt),
      .i_wram_rdata   (pka_wram_rdata),
      .o_out          (out),
      .o_fsm_err      (fsm_err),
      .o_clk_req      (clk_req)
  );

  always_comb begin
    wram_req = '0;
    wram_we = '0;
    wram_addr = '0;
    wram_wdata = '0;
    wram_wmask = '0;
    wram_req[WC_PKA] = pka_wram_req;
    wram_we[WC_PKA] = pka_wram_we;
    wram_addr[WC_PKA] = (addr_force && (pka_wram_addr == fault_from)) ? fault_to : pka_wram_addr;
    wram_wdata[WC_PKA] = pka_wram_wdata;
    wram_wmask[WC_PKA] = pka_wram_wmask;
  end

  assign pka_wram_gnt   = wram_gnt[WC_PKA];
  assign pka_wram_rdata = wram_rdata ^ rdata_flip;

  // A zeroize starts the RAM's full wipe as in the top level, which refuses a request
  // in the zeroize's own cycle
  igp_wram u_wram (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_wipe       (zeroize),
      .o_wipe_busy  (wipe_busy),
      .i_range_wipe (range_wipe),
      .i_range_first('0),
      .i_range_last (WRAM_ADDR_W'(WRAM_ROWS - 1)),
      .o_range_busy (range_busy),
      .o_range_done (range_done),
      .i_req        (wram_req),
      .i_we         (wram_we),
      .i_addr       (wram_addr),
      .i_wdata      (wram_wdata),
      .i_wmask      (wram_wmask),
      .o_gnt        (wram_gnt),
      .o_rdata      (wram_rdata),
      .o_busy       (wram_busy),
      .o_fsm_err    (wram_fsm_err)
  );

  `include "tb_igp_pka_hooks.svh"

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // Count cycles
  always @(posedge clk) cycle <= cycle + 1;

  // Step state the monitors below follow
  bit in_step = 1'b0;
  bit allow_lanes = 1'b0;
  bit allow_entropy = 1'b0;
  bit allow_ram = 1'b0;
  int unsigned dones = 0;

  // Check every cycle: one-hot control, one done per step, no handshake outside its
  // step, the RAM granted at once, and the clock request while busy
  always @(negedge clk) begin
    if (rst_n) begin
      if (fsm_err || wram_fsm_err) begin
        errors++;
        $error("control state not one-hot (engine %b, work RAM %b)", fsm_err, wram_fsm_err);
      end
      if (done) begin
        dones++;
        if (!in_step) begin
          errors++;
          $error("done outside a step");
        end
      end
      if (lane_valid && !allow_lanes) begin
        errors++;
        $error("lane valid outside a hash step");
      end
      if (ent_req && !allow_entropy) begin
        errors++;
        $error("entropy request outside the draw");
      end
      if (pka_wram_req && !allow_ram) begin
        errors++;
        $error("work RAM request outside a step");
      end
      if (pka_wram_req && !pka_wram_gnt && !zeroize) begin
        errors++;
        $error("work RAM request not granted at once (row %0d)", pka_wram_addr);
      end
      if (busy && !clk_req) begin
        errors++;
        $error("engine busy without its clock request");
      end
      if (measure_valid && !(in_step && step == PKA_HASH && hash == PH_MEASURE)) begin
        errors++;
        $error("measure lane outside a MEASURE hash step");
      end
    end
  end

  // Tell whether any check code holds its good value
  function automatic bit codes_good();
    for (int unsigned code = 0; code < NUM_PKA_CHECKS; code++) begin
      if (codes[code] == CODE_GOOD) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Program counter of each kind's output load, learned in its first run
  int unsigned out_pc[NUM_KINDS];
  bit out_pc_seen[NUM_KINDS];

  // Case fields
  function automatic logic [63:0] word(int unsigned index, int unsigned offset);
    return case_mem[index*CASE_WORDS+offset];
  endfunction

  function automatic logic [255:0] word256(int unsigned index, int unsigned offset);
    return {
      word(index, offset + 3), word(index, offset + 2), word(index, offset + 1), word(index, offset)
    };
  endfunction

  function automatic int unsigned kind_of(int unsigned index);
    return (word(index, W_HEAD) & 64'hff) == KIND_SIGN ? 1 : 0;
  endfunction

  function automatic logic [31:0] entropy_word(int unsigned index, int unsigned number);
    logic [63:0] pair;
    pair = word(index, W_ENTROPY + number / 2);
    return (number % 2 == 0) ? pair[31:0] : pair[63:32];
  endfunction

  // Per-kind reference trace and step lengths
  logic [63:0] trace_ref[NUM_KINDS][$];
  logic [63:0] trace_now[$];
  bit trace_on = 1'b0;
  int unsigned run_cycles_ref[NUM_KINDS];
  int unsigned hash_cycles_ref[8];
  bit run_cycles_seen[NUM_KINDS];
  bit hash_cycles_seen[8];

  // One trace entry: instruction step, RAM request, write enable and row, and the
  // handshakes the engine drives
  function automatic logic [63:0] trace_entry();
    return {
      hook_step(),
      4'(0),
      lane_valid,
      ent_req,
      measure_valid,
      busy,
      done,
      pka_wram_req,
      pka_wram_we,
      pka_wram_req ? pka_wram_addr : WRAM_ADDR_W'(0)
    };
  endfunction

  // Record the trace of every hash and run step while asked to
  always @(negedge clk) begin
    if (trace_on) trace_now.push_back(trace_entry());
  end

  // Stalls of one case
  int unsigned stall_percent = 0;
  int unsigned withhold_percent = 0;

  // Draw step: hand out the engine's words, the acknowledge withheld at random
  task automatic draw_step(input int unsigned index, input int unsigned words, input string name,
                           output int unsigned cycles);
    int unsigned taken;
    taken = 0;
    cycles = 0;
    allow_entropy = 1'b1;
    allow_ram = 1'b1;
    in_step = 1'b1;
    step = PKA_DRAW;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    forever begin
      #1;
      cycles++;
      if (cycles > DRAW_TIMEOUT) $fatal(1, "%s: no draw done after %0d cycles", name, cycles);
      ent_ack  = ent_req && (taken < words) && ($urandom_range(99) >= withhold_percent);
      ent_data = ent_ack ? entropy_word(index, taken) : $urandom();
      #1;
      if (ent_ack) taken++;
      if (done) break;
      check(busy, $sformatf("%s: draw not busy in cycle %0d", name, cycles));
      @(negedge clk);
    end
    @(negedge clk);
    ent_ack = 1'b0;
    in_step = 1'b0;
    allow_entropy = 1'b0;
    check(taken == words, $sformatf("%s: %0d words drawn, expected %0d", name, taken, words));
    check(!ent_req, $sformatf("%s: entropy request after the draw", name));
    check(!busy && !done, $sformatf("%s: busy or done after the draw's done", name));
  endtask

  // Hash step: take the engine's lanes as the Keccak unit would, check each, and put
  // the output lanes on the port in two random shares
  task automatic hash_step(input int unsigned index, input pka_hash_e operation,
                           input int unsigned source_offset, input int unsigned lanes,
                           input int unsigned feed_offset, input int unsigned outputs,
                           input string name, output int unsigned cycles);
    int unsigned sent;
    int unsigned wait_cycles;
    int unsigned perm_left;
    int unsigned fed;
    int unsigned measured;
    bit perm_running;
    logic [LANE_W-1:0] expected;
    logic [LANE_W-1:0] value;
    sent = 0;
    fed = 0;
    measured = 0;
    cycles = 0;
    perm_running = 1'b0;
    perm_left = 0;
    wait_cycles = ((operation == PH_D1) || (operation == PH_D2) || (operation == PH_K1) ||
                   (operation == PH_K2)) ? VAULT_LANES + 1 : 0;
    allow_lanes = 1'b1;
    allow_ram = 1'b1;
    in_step = 1'b1;
    step = PKA_HASH;
    hash = operation;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    forever begin
      #1;
      cycles++;
      if (cycles > HASH_TIMEOUT) $fatal(1, "%s: no hash done after %0d cycles", name, cycles);

      // Lane port: ready after the vault's lanes and until the last lane
      lane_ready = (cycles > wait_cycles) && (sent < lanes) && !perm_running && (fed == 0) &&
          ($urandom_range(99) >= stall_percent);

      // Output lanes after the permutation, one a cycle
      out_valid = 1'b0;
      out_a = '0;
      out_b = '0;
      if (perm_running) begin
        if (perm_left == 0) begin
          value = word(index, feed_offset + fed);
          out_valid = 1'b1;
          out_a = {$urandom(), $urandom()};
          out_b = out_a ^ value;
          fed++;
          if (fed == outputs) perm_running = 1'b0;
        end else begin
          perm_left--;
        end
      end
      #1;

      // Lane taken at the next edge
      if (lane_valid && lane_ready) begin
        expected = word(index, source_offset + sent);
        check(lane == expected, $sformatf(
              "%s: lane %0d is %h, expected %h", name, sent, lane, expected));
        check(lane_last == (sent + 1 == lanes), $sformatf(
              "%s: lane %0d last flag %b", name, sent, lane_last));
        sent++;
        if (sent == lanes) begin
          perm_running = 1'b1;
          perm_left = (stall_percent != 0) ? $urandom_range(2 * PERM_CYCLES, 1) : PERM_CYCLES;
        end
      end

      // Joined measure lanes, public, in lane order
      if (measure_valid) begin
        expected = word(index, W_FEED_MEASURE + measured);
        check(measure_lane == expected, $sformatf(
              "%s: measure lane %0d is %h, expected %h", name, measured, measure_lane, expected));
        measured++;
      end

      if (done) break;
      check(busy, $sformatf("%s: hash step not busy in cycle %0d", name, cycles));
      @(negedge clk);
      lane_ready = 1'b0;
    end
    @(negedge clk);
    lane_ready = 1'b0;
    out_valid = 1'b0;
    in_step = 1'b0;
    allow_lanes = 1'b0;
    check(sent == lanes, $sformatf("%s: %0d lanes sourced, expected %0d", name, sent, lanes));
    check(fed == outputs, $sformatf("%s: done after %0d of %0d output lanes", name, fed, outputs));
    if (operation == PH_MEASURE) begin
      check(measured == HASH_LANES, $sformatf(
            "%s: %0d measure lanes, expected %0d", name, measured, HASH_LANES));
    end else begin
      check(measured == 0, $sformatf("%s: measure lanes in a derive", name));
    end
    check(!busy && !done, $sformatf("%s: busy or done after the hash step's done", name));

    // Step lengths without stalls are fixed
    if (stall_percent == 0) begin
      if (!hash_cycles_seen[operation]) begin
        hash_cycles_seen[operation] = 1'b1;
        hash_cycles_ref[operation]  = cycles;
      end
      check(cycles == hash_cycles_ref[operation], $sformatf(
            "%s: hash step took %0d cycles, %0d before", name, cycles, hash_cycles_ref[operation]));
    end
  endtask

  // Secret values that the output register must never hold, 64 bits at a time
  function automatic bit out_has_secret(input int unsigned index, output int unsigned which);
    logic [63:0] secret;
    for (int unsigned number = 0; number < SECRET_WORDS; number++) begin
      secret = word(index, W_SECRET + number);
      if (secret == '0) continue;
      for (int unsigned chunk = 0; chunk < OUT_W / 64; chunk++) begin
        if (out[64*chunk+:64] == secret) begin
          which = number;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Set the four rows of an element to zero
  task automatic zero_element(input int unsigned row);
    for (int unsigned offset = 0; offset < 4; offset++) u_wram.u_ram.mem[row+offset] = '0;
  endtask

  task automatic load_fault(input int unsigned index);
    logic [63:0] trigger;
    logic [63:0] target;
    trigger = word(index, W_FAULT);
    target = word(index, W_VALUE);
    fault_kind = word(index, W_HEAD) >> 16;
    fault_pc = trigger[15:0];
    fault_entry = trigger[31:16];
    fault_delay = trigger[47:32];
    fault_release = trigger[63:48];
    if ((fault_pc == PC_OUT_LOAD) || (fault_release == PC_AFTER_OUT_LOAD)) begin
      if (!out_pc_seen[kind_of(index)]) $fatal(1, "case %0d: output load not seen yet", index);
      if (fault_pc == PC_OUT_LOAD) fault_pc = out_pc[kind_of(index)];
      if (fault_release == PC_AFTER_OUT_LOAD) fault_release = out_pc[kind_of(index)] + 1;
    end
    fault_index = target[15:0];
    fault_from = target[23:16];
    fault_to = target[31:24];
    fault_phase = target[39:32];
    fault_in_phase = 1'b0;
    fault_mask = word(index, W_MASK);
    for (int unsigned i = 0; i < OUT_W / 64; i++) fault_force[64*i+:64] = word(index, W_FORCE + i);
    fault_entries = 0;
    fault_waited = 0;
    fault_fired = 1'b0;
    fault_held = 1'b0;
    abort_mul_busy = 1'b0;
    pc_before = '1;
  endtask

  // Follow the program counter, fire the fault at its trigger and lift a held one
  task automatic fault_cycle(input int unsigned cycles, input string name);
    logic [8:0] pc;
    bit entered;
    pc = hook_pc();
    entered = (pc != pc_before);
    pc_before = pc;
    if (fault_held && entered && (pc == fault_release)) begin
      case (fault_kind)
        FAULT_RAM: u_wram.u_ram.mem[fault_index] = u_wram.u_ram.mem[fault_index] ^ fault_mask;
        FAULT_BASE: hook_release_base();
        FAULT_RDATA: rdata_flip = '0;
        FAULT_ADDR: addr_force = 1'b0;
        FAULT_OUTSRC: hook_release_outsrc();
        default: ;
      endcase
      fault_held = 1'b0;
      $display("%s: %0d: fault lifted at pc %0d in run cycle %0d", name, cycle, pc, cycles);
    end
    if (fault_fired) return;
    if (fault_entries != fault_entry) begin
      if (entered && (pc == fault_pc)) fault_entries++;
      if (fault_entries != fault_entry) return;
    end
    if (!fault_in_phase) begin
      if ((fault_phase != 0) && !((pc == fault_pc) && hook_phase(fault_phase - 1))) return;
      fault_in_phase = 1'b1;
    end
    if (fault_waited != fault_delay) begin
      fault_waited++;
      return;
    end
    $display("%s: %0d: fault %0d at pc %0d entry %0d + %0d, run cycle %0d, index %0d, mask %h",
             name, cycle, fault_kind, pc, fault_entries, fault_delay, cycles, fault_index,
             fault_mask);
    case (fault_kind)
      FAULT_RAM: u_wram.u_ram.mem[fault_index] = u_wram.u_ram.mem[fault_index] ^ fault_mask;
      FAULT_REG: hook_deposit_reg(fault_index, fault_mask);
      FAULT_SWAP: hook_deposit_swap();
      FAULT_SCALAR: hook_deposit_scalar(fault_index);
      FAULT_ZERO: begin
        zero_element(fault_index);
        if (fault_from != '0) zero_element(fault_from);
      end
      FAULT_BASE: hook_force_base(fault_force[P256_W-1:0]);
      FAULT_RDATA: rdata_flip = fault_mask;
      FAULT_ADDR: addr_force = 1'b1;
      FAULT_ZEROIZE: begin
        zeroize = 1'b1;
        abort_mul_busy = hook_mul_busy();
      end
      FAULT_CLEAR: begin
        clear = 1'b1;
        abort_mul_busy = hook_mul_busy();
      end
      FAULT_OUTSRC: hook_force_outsrc(fault_force);
      default: $fatal(1, "%s: unknown fault kind %0d", name, fault_kind);
    endcase
    fault_fired = 1'b1;
    fault_held  = (fault_release != NO_RELEASE);
  endtask

  // Run step, checked against the model, or aborted by the case's zeroize or clear
  task automatic run_step(input int unsigned index, input int unsigned kind_index,
                          input string name, output int unsigned cycles, output bit aborted);
    logic [OUT_W-1:0] out_seen;
    int unsigned which;
    bit faulting;
    load_fault(index);
    faulting = (fault_kind != FAULT_NONE);
    cycles = 0;
    aborted = 1'b0;
    out_seen = out;
    allow_ram = 1'b1;
    in_step = 1'b1;
    step = PKA_RUN;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    forever begin
      #1;
      cycles++;
      if (cycles > RUN_TIMEOUT) $fatal(1, "%s: no run done after %0d cycles", name, cycles);
      if (faulting) fault_cycle(cycles, name);
      if (zeroize || clear) begin
        aborted = 1'b1;
        break;
      end
      #1;
      if (hook_out_load()) begin
        if (!out_pc_seen[kind_index]) $display("%s: output load at pc %0d", name, hook_pc());
        check(!out_pc_seen[kind_index] || (out_pc[kind_index] == hook_pc()), $sformatf(
              "%s: output load at pc %0d, before at %0d", name, hook_pc(), out_pc[kind_index]));
        out_pc_seen[kind_index] = 1'b1;
        out_pc[kind_index] = hook_pc();
      end
      if (out !== out_seen) begin
        out_seen = out;
        check(!out_has_secret(index, which), $sformatf(
              "%s: output register holds secret word %0d in run cycle %0d", name, which, cycles));
      end
      if (done) break;
      check(busy, $sformatf("%s: run not busy in cycle %0d", name, cycles));
      if ((cycles % 200000) == 0) $display("%s: %0d: run cycle %0d", name, cycle, cycles);
      @(negedge clk);
    end
    if (faulting)
      check(fault_fired && !fault_held, $sformatf(
            "%s: fault %s by the done", name, fault_fired ? "still held" : "never fired"));
    if (aborted) return;
    if (!run_cycles_seen[kind_index]) begin
      run_cycles_seen[kind_index] = 1'b1;
      run_cycles_ref[kind_index]  = cycles;
    end
    check(cycles == run_cycles_ref[kind_index], $sformatf(
          "%s: run took %0d cycles, %0d before", name, cycles, run_cycles_ref[kind_index]));
  endtask

  // Results at the run's done, then the ranged wipe and the unit clear
  task automatic check_result(input int unsigned index, input string name);
    logic [63:0] head;
    unit_status_e expected_status;
    logic [2:0] allowed;
    bit status_ok;
    unit_status_e status_at_done;
    logic [NUM_PKA_CHECKS-1:0][1:0] expected_codes;
    logic [3:0] out_check;
    logic [OUT_W-1:0] expected_out;
    int unsigned which;
    string regs;
    head = word(index, W_HEAD);
    expected_status = unit_status_e'(head[27:24]);
    allowed = head[58:56];
    out_check = head[31:28];
    expected_codes = head[32+:2*NUM_PKA_CHECKS];
    expected_out = {word256(index, W_OUT + 4), word256(index, W_OUT)};

    // Status and codes in the done cycle. Beside a bad code the engine may report
    // UNIT_CHECK or the status of its values.
    status_ok = (allowed[0] && status == UNIT_OK) || (allowed[1] && status == UNIT_RETRY) ||
        (allowed[2] && status == UNIT_CHECK);
    check(status_ok, $sformatf(
          "%s: status %b, expected %b (set %b)", name, status, expected_status, allowed));
    status_at_done = status;
    for (int unsigned code = 0; code < NUM_PKA_CHECKS; code++) begin
      check(codes[code] == expected_codes[code], $sformatf(
            "%s: code %0d is %b, expected %b", name, code, codes[code], expected_codes[code]));
    end

    // Output register: the model's value, also after a fault that the model follows
    // exactly, and never a secret
    if (out_check == OUT_EXACT) begin
      check(out == expected_out, $sformatf("%s: output %h, expected %h", name, out, expected_out));
    end
    check(!out_has_secret(index, which), $sformatf(
          "%s: output register holds secret word %0d at the done", name, which));

    // Every other register is zero at the done
    check(hook_regs_zero(regs), $sformatf("%s: registers not zero at the done: %s", name, regs));

    // Status, codes and output held until the clear
    @(negedge clk);
    in_step = 1'b0;
    check(!busy && !done, $sformatf("%s: busy or done after the run's done", name));
    check(status == status_at_done, $sformatf("%s: status not held after the done", name));
    check(codes == expected_codes, $sformatf("%s: codes not held after the done", name));
    wipe_and_clear(name);
  endtask

  // Ranged wipe of every row, as the dispatcher runs it, then the end-of-command clear
  task automatic wipe_and_clear(input string name);
    int unsigned waited;
    int unsigned rows;
    string regs;
    allow_ram  = 1'b0;
    range_wipe = 1'b1;
    @(negedge clk);
    range_wipe = 1'b0;
    waited = 0;
    while (range_busy && waited < WIPE_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(!range_busy, $sformatf("%s: ranged wipe not done", name));
    rows = 0;
    for (int unsigned row = 0; row < WRAM_ROWS; row++) begin
      if (u_wram.u_ram.mem[row] !== '0) rows++;
    end
    check(rows == 0, $sformatf("%s: %0d work RAM rows not zero after the wipe", name, rows));
    check(u_wram.u_ram.rdata_r === '0, $sformatf("%s: RAM read data not zero after the wipe", name
          ));
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    #1;
    check(out == '0, $sformatf("%s: output register not zero after the clear", name));
    check(!codes_good(), $sformatf("%s: good code after the clear: %b", name, codes));
    check(hook_regs_zero(regs), $sformatf("%s: registers not zero after the clear: %s", name, regs
          ));
    check(!busy && !done, $sformatf("%s: busy or done after the clear", name));
    repeat (2) @(negedge clk);
    check(!clk_req, $sformatf("%s: clock request after the clear", name));
  endtask

  // After a zeroize or clear in the run: everything zero at once, no done, and the
  // RAM wiped as after a zeroize
  task automatic check_abort(input int unsigned index, input string name);
    string regs;
    int unsigned dones_before;
    @(negedge clk);
    zeroize = 1'b0;
    clear = 1'b0;
    in_step = 1'b0;
    allow_ram = 1'b0;
    #1;
    check(out == '0, $sformatf("%s: output register not zero after the abort", name));
    check(!codes_good(), $sformatf("%s: good code after the abort: %b", name, codes));
    check(hook_regs_zero(regs), $sformatf("%s: registers not zero after the abort: %s", name, regs
          ));
    check(!busy, $sformatf("%s: busy after the abort", name));
    dones_before = dones;
    repeat (ABORT_WATCH) begin
      @(negedge clk);
      check(!busy && !pka_wram_req && !lane_valid && !ent_req, $sformatf(
            "%s: engine active after the abort", name));
    end
    check(dones == dones_before, $sformatf("%s: done after the abort", name));
    while (wipe_busy) @(negedge clk);
    wipe_and_clear(name);
  endtask

  // Compare the recorded trace with the reference of its kind
  task automatic trace_compare(input int unsigned kind_index, input string name);
    int unsigned length;
    int first;
    length = trace_ref[kind_index].size();
    check(length != 0, $sformatf("%s: no reference trace", name));
    check(trace_now.size() == length, $sformatf(
          "%s: trace of %0d cycles, reference %0d", name, trace_now.size(), length));
    first = -1;
    for (int unsigned i = 0; i < length && i < trace_now.size(); i++) begin
      if (trace_now[i] !== trace_ref[kind_index][i]) begin
        first = i;
        break;
      end
    end
    check(first < 0, $sformatf(
          "%s: trace differs from cycle %0d: %h, reference %h",
          name,
          first,
          (first < 0) ? 64'h0 : trace_now[first],
          (first < 0) ? 64'h0 : trace_ref[kind_index][first]
          ));
    if (first < 0) $display("%s: trace equal to the reference in all %0d cycles", name, length);
  endtask

  // One command, as the dispatcher runs it
  task automatic run_case(input int unsigned index);
    logic [63:0] head;
    logic [63:0] timing;
    logic [7:0] kind;
    logic [7:0] flags;
    logic [7:0] fault;
    int unsigned kind_index;
    int unsigned cycles;
    int unsigned total;
    int unsigned draw_cycles;
    bit aborted;
    string name;
    string regs;
    string command;
    head   = word(index, W_HEAD);
    timing = word(index, W_TIMING);
    kind   = head[7:0];
    flags  = head[15:8];
    fault  = head[23:16];
    name   = $sformatf("case %0d", index);
    check(word(index, W_MAGIC) == MAGIC, $sformatf("%s: record layout mismatch", name));
    void'($urandom(timing[31:0]));
    stall_percent = flags[FLAG_STALL] ? int'(timing[39:32]) : 0;
    withhold_percent = flags[FLAG_STALL] ? int'(timing[47:40]) : 0;
    measure = word256(index, W_MEASURE);
    label = word256(index, W_LABEL);
    total = 0;
    trace_now.delete();

    if (kind == KIND_MEASURE) begin
      sign = 1'b0;
      $display("%s: %0d: MEASURE", name, cycle);
      hash_step(index, PH_MEASURE, W_SOURCE_MEASURE, 2 * HASH_LANES, W_FEED_MEASURE, HASH_LANES,
                name, cycles);
      check(hook_regs_zero(regs), $sformatf(
            "%s: registers not zero after the MEASURE: %s", name, regs));
      wipe_and_clear(name);
      $display("%s: MEASURE in %0d cycles", name, cycles);
      return;
    end

    kind_index = (kind == KIND_SIGN) ? 1 : 0;
    sign = (kind == KIND_SIGN);
    command = sign ? "ATTEST_SIGN" : "ATTEST_KEY";
    $display("%s: %0d: %s, fault kind %0d, flags %b", name, cycle, command, fault, flags);
    draw_step(index, sign ? ATTEST_SIGN_WORDS : ATTEST_KEY_WORDS, name, draw_cycles);
    repeat (STEP_GAP) @(negedge clk);

    // Keccak operations in the order of the command
    trace_on = 1'b1;
    hash_step(index, PH_D1, W_SOURCE_D, 4, W_FEED_D1, XOF_LANES, name, cycles);
    total += cycles;
    repeat (STEP_GAP) @(negedge clk);
    hash_step(index, PH_D2, W_SOURCE_D, 4, W_FEED_D2, XOF_LANES, name, cycles);
    total += cycles;
    if (sign) begin
      repeat (STEP_GAP) @(negedge clk);
      hash_step(index, PH_E, W_SOURCE_E, 8, W_FEED_E, HASH_LANES, name, cycles);
      total += cycles;
      repeat (STEP_GAP) @(negedge clk);
      hash_step(index, PH_K1, W_SOURCE_K, 12, W_FEED_K1, XOF_LANES, name, cycles);
      total += cycles;
      repeat (STEP_GAP) @(negedge clk);
      hash_step(index, PH_K2, W_SOURCE_K, 12, W_FEED_K2, XOF_LANES, name, cycles);
      total += cycles;
    end
    $display("%s: %0d: draw in %0d cycles, hash steps in %0d", name, cycle, draw_cycles, total);
    repeat (STEP_GAP) @(negedge clk);

    run_step(index, kind_index, name, cycles, aborted);
    trace_on = 1'b0;
    total += cycles;
    if (aborted) begin
      $display("%s: %0d: aborted in run cycle %0d, multiplier %s", name, cycle, cycles,
               abort_mul_busy ? "busy" : "empty");
      if (flags[FLAG_MUL_BUSY])
        check(abort_mul_busy, $sformatf("%s: multiplier empty at the abort", name));
      check_abort(index, name);
      return;
    end
    $display("%s: %0d: run in %0d cycles, %0d with the hash steps", name, cycle, cycles, total);
    check(total <= COMMAND_BUDGET, $sformatf(
          "%s: %0d cycles from the draw to the run's done, over %0d", name, total, COMMAND_BUDGET));
    check_result(index, name);

    // Trace of the hash and run steps, the same for every scalar and entropy value
    if (flags[FLAG_TRACE_REF]) begin
      trace_ref[kind_index] = trace_now;
      $display("%s: reference trace of %0d cycles", name, trace_now.size());
    end
    if (flags[FLAG_TRACE_CMP]) trace_compare(kind_index, name);
    trace_now.delete();
  endtask

  initial begin
    string cases_file;
    int unsigned count;
    if (!$value$plusargs("cases=%s", cases_file)) $fatal(1, "missing +cases=FILE");
    for (int unsigned i = 0; i < MAX_CASES * CASE_WORDS; i++) case_mem[i] = '0;
    $readmemh(cases_file, case_mem);
    count = 0;
    while (count < MAX_CASES && word(
        count, W_HEAD
    ) != KIND_END) begin
      if (word(count, W_MAGIC) != MAGIC) $fatal(1, "case %0d: no record", count);
      count++;
    end
    if (count == 0 || count == MAX_CASES) $fatal(1, "%0d cases read from %s", count, cases_file);

    // Reset, then wait out the work RAM's own wipe
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (wipe_busy) @(negedge clk);
    @(negedge clk);
    check(!busy && !done && out == '0, "engine not idle after reset");

    for (int unsigned index = 0; index < count; index++) run_case(index);

    $display("tb_igp_pka: %0d cases, %0d checks, %0d errors, %0d cycles", count, checks, errors,
             cycle);
    if (errors != 0) $fatal(1, "tb_igp_pka: FAILED");
    $display("tb_igp_pka: PASSED");
    $finish;
  end

endmodule
