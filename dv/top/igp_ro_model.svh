// Ring-oscillator array and power switch model

class igp_ro_model;
  typedef enum int {
    RO_DEVICE,
    RO_EQUAL
  } mode_e;

  // One measurement at the ports. Cycle numbers are ctl.cycle as read at the edge
  // that ends the cycle, as in the SRAM model.
  typedef struct {
    int unsigned power_cycle;
    int unsigned group;
    int unsigned run_rise;
    int unsigned run_fall;
    int unsigned gate;
    int unsigned first_read;
    int unsigned last_read;
    int unsigned reads;
    bit          complete;
  } measure_t;

  // One power cycle at the ports
  typedef struct {
    int unsigned req_rise;
    int unsigned ack_rise;
    int unsigned req_fall;
    int unsigned first_measure;
    int unsigned measures;
    int unsigned first_run;
    int unsigned last_read;
    bit          acknowledged;
    bit          ended;
    bit          aborted;
  } power_cycle_t;

  localparam int unsigned OSCILLATORS = SPEC_RO_GROUPS * 2 * RO_PAIRS;
  localparam int unsigned GROUP_OSCILLATORS = 2 * RO_PAIRS;
  localparam int unsigned NOISE_DRAWS = 12;
  localparam int unsigned COUNT_MAX = (1 << RO_COUNT_W) - 1;
  localparam int unsigned FRACTION_W = 32;
  localparam int unsigned NOISE_SHIFT = 17;
  localparam int unsigned RUN_SPACING = 2;
  localparam int unsigned READ_TO_FALL = 2;
  localparam int unsigned QUIET_NEVER = 32'hffff_ffff;
  localparam int NONE = -1;

  // Frequency of every oscillator in counts per clock cycle, 32 fraction bits. A
  // frequency of zero is a dead oscillator, and all ones saturates its counter.
  localparam logic [47:0] FREQ_EQUAL = 48'h2_8000_0000;
  localparam logic [47:0] SIGMA_NOMINAL = 48'd1503239;

  virtual igp_ro_if vif;
  virtual igp_ctl_if ctl;

  logic [47:0] freq[OSCILLATORS];
  logic [47:0] sigma = SIGMA_NOMINAL;
  logic [63:0] prng = 64'h1;
  mode_e mode = RO_DEVICE;
  int dead = NONE;
  int saturated = NONE;

  // Power switch behaviour, delays in ns as in the SRAM model
  real on_delay = 37.9;
  real off_delay = 19.1;
  int unsigned spread_tenths = 400;
  igp_rand rng;
  bit ack_never = 1'b0;
  bit ack_hold = 1'b0;
  bit powered = 1'b0;

  // Acknowledges the block did not ask for, as in the SRAM model: free_ack raises the
  // acknowledge by itself for a number of sampling edges, and a non-zero late_cycles
  // answers the next request late_cycles cycles after it rose, for late_hold edges,
  // whatever the request does by then. The edges lie FREE_EDGE_NS after a rising
  // clock edge, vif.ack_free is high from the rise until the first edge that samples
  // the fall, and such a power-up is not counted in powerups.
  localparam real FREE_EDGE_NS = 3.1;
  int unsigned late_cycles = 0;
  int unsigned late_hold = 1;
  int unsigned free_acks = 0;
  int unsigned free_request_cycle = 0;
  int unsigned free_rise_cycle = 0;
  int unsigned free_fall_cycle = 0;
  event free_done;

  // Register values as the test last wrote them, back at their reset values in reset
  int unsigned settle = PWR_SETTLE_RESET;
  int unsigned off = PWR_OFF_RESET;
  int unsigned gate = RO_GATE_RESET;

  // Observations
  int unsigned powerups = 0;
  int unsigned violations = 0;
  int unsigned req_rise_cycle = 0;
  int unsigned req_fall_cycle = 0;
  int unsigned ack_rise_cycle = 0;
  int unsigned ack_fall_cycle = 0;
  power_cycle_t power_cycles[$];
  measure_t measures[$];

  // Counts of the group of the last finished gate, a in [15:0] and b in [31:16]
  logic [31:0] counts[RO_PAIRS];

  // Port history between edges
  int unsigned reset_edges = 0;
  bit started = 1'b0;
  bit req_before = 1'b0;
  bit ack_before = 1'b0;
  bit run_before = 1'b0;
  bit reset_before = 1'b1;
  int unsigned quiet = QUIET_NEVER;
  int unsigned run_length = 0;
  int unsigned run_gate = RO_GATE_RESET;
  bit measuring = 1'b0;
  bit gate_done = 1'b0;
  int unsigned next_pair = 0;
  int unsigned last_pair_cycle = 0;
  bit last_pair_seen = 1'b0;
  bit abort_pending = 1'b0;

  function new(virtual igp_ro_if vif, virtual igp_ctl_if ctl);
    this.vif = vif;
    this.ctl = ctl;
    rng = new(64'h5eed_0f90_1700_0002);
    foreach (freq[o]) freq[o] = FREQ_EQUAL;
  endfunction

  // Load one frequency a line, oscillator 0 first
  function void load_freq(string path);
    int fd;
    int count;
    int unsigned index = 0;
    logic [47:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open RO frequencies %s", path);
    while (!$feof(fd) && index < OSCILLATORS) begin
      count = $fscanf(fd, "%h\n", value);
      if (count == 1) begin
        freq[index] = value;
        index++;
      end
    end
    $fclose(fd);
    if (index != OSCILLATORS) $fatal(1, "%s holds %0d oscillators, expected %0d", path, index,
                                     OSCILLATORS);
    mode = RO_DEVICE;
    dead = NONE;
    saturated = NONE;
  endfunction

  function void seed(logic [63:0] value);
    if (value == 0) $fatal(1, "xorshift64* seed must be non-zero");
    prng = value;
  endfunction

  // Advance xorshift64* once and return its output
  function logic [63:0] step();
    logic [63:0] x = prng;
    x ^= x >> 12;
    x ^= x << 25;
    x ^= x >> 27;
    prng = x;
    return x * 64'h2545_f491_4f6c_dd1d;
  endfunction

  // Draw the noise and phase of one oscillator and return its count after a gate of
  // length cycles
  function logic [15:0] count_of(int unsigned oscillator, int unsigned length);
    logic [63:0] draw;
    longint gsum = 0;
    longint noise;
    logic signed [127:0] total;
    logic [47:0] base = (mode == RO_EQUAL) ? FREQ_EQUAL : freq[oscillator];
    for (int unsigned i = 0; i < NOISE_DRAWS; i++) begin
      draw = step();
      gsum += longint'(draw[63:48]);
    end
    gsum = 2 * gsum - longint'(NOISE_DRAWS) * longint'(COUNT_MAX);
    noise = (gsum * longint'(sigma)) >>> NOISE_SHIFT;
    draw = step();

    // Count the whole cycles, then clamp to the counter range
    total = (128'(signed'({1'b0, base})) + 128'(noise)) * 128'(length) + 128'(draw[63:32]);
    total = total >>> FRACTION_W;
    if (base == '0 || int'(oscillator) == dead) return '0;
    if (int'(oscillator) == saturated) return 16'(COUNT_MAX);
    if (total < 0) return '0;
    if (total > COUNT_MAX) return 16'(COUNT_MAX);
    return 16'(total);
  endfunction

  // Every oscillator of a group, in oscillator order
  function void gate_end(int unsigned group, int unsigned length);
    logic [15:0] count[GROUP_OSCILLATORS];
    for (int unsigned k = 0; k < GROUP_OSCILLATORS; k++)
      count[k] = count_of(GROUP_OSCILLATORS * group + k, length);
    for (int unsigned p = 0; p < RO_PAIRS; p++) counts[p] = {count[2*p+1], count[2*p]};
  endfunction

  // Tell a power cycle that a zeroize ends it. Until the port is quiet again its
  // measurement may stop short and reads are answered without the protocol checks.
  function void note_abort();
    if (req_before && power_cycles.size() > 0) power_cycles[$].aborted = 1'b1;
    abort_pending = 1'b1;
  endfunction

  function void violation(string what);
    violations++;
    igp_check::require($sformatf("RO port, cycle %0d: %s", ctl.cycle, what), 1'b0);
  endfunction

  task run();
    vif.pwr_ack = 1'b0;
    vif.ack_free = 1'b0;
    vif.rdata <= 'x;
    fork
      power_loop();
      port_loop();
    join_none
  endtask

  // Answer the power request after the programmed delays
  task power_loop();
    wait (started);
    forever begin
      wait (vif.pwr_req === 1'b1);
      if (ack_never) begin
        while (vif.pwr_req === 1'b1) @(vif.pwr_req);
        continue;
      end
      if (late_cycles != 0) begin
        late_ack();
        continue;
      end
      #(on_delay + 0.1 * rng.below(spread_tenths + 1));
      if (vif.pwr_req !== 1'b1) continue;
      powerups++;
      vif.pwr_ack = 1'b1;
      powered = 1'b1;

      // Hold power until the request falls and the test releases it
      while (vif.pwr_req === 1'b1) @(vif.pwr_req);
      while (ack_hold) @(posedge vif.clk);
      #(off_delay + 0.1 * rng.below(spread_tenths + 1));
      vif.pwr_ack = 1'b0;
      powered = 1'b0;
      ack_fall_cycle = ctl.cycle;
    end
  endtask

  // Answer the request that has just risen late_cycles cycles after its rise, as in
  // the SRAM model
  task automatic late_ack();
    int unsigned delay = late_cycles;
    late_cycles = 0;
    if (delay < 2) $fatal(1, "RO late acknowledge of %0d cycles", delay);
    @(posedge vif.clk);
    free_request_cycle = ctl.cycle;
    repeat (delay - 2) @(posedge vif.clk);
    free_ack(late_hold);
  endtask

  // Drive the acknowledge high by itself for exactly high sampling edges and return at
  // the first edge that samples it low, as in the SRAM model
  task automatic free_ack(int unsigned high);
    if (high == 0) $fatal(1, "RO free acknowledge of zero cycles");
    @(posedge vif.clk);
    #(FREE_EDGE_NS);
    vif.ack_free = 1'b1;
    vif.pwr_ack = 1'b1;
    powered = 1'b1;
    @(posedge vif.clk);
    free_rise_cycle = ctl.cycle;
    repeat (high - 1) @(posedge vif.clk);
    #(FREE_EDGE_NS);
    vif.pwr_ack = 1'b0;
    powered = 1'b0;
    ack_fall_cycle = ctl.cycle;
    @(posedge vif.clk);
    free_fall_cycle = ctl.cycle;
    vif.ack_free = 1'b0;
    free_acks++;
    ->free_done;
    $display("[%0d] RO acknowledge high by itself from cycle %0d, low from cycle %0d", ctl.cycle,
             free_rise_cycle, free_fall_cycle);
  endtask

  task port_loop();
    forever begin
      @(posedge vif.clk);
      sample_edge();
    end
  endtask

  task sample_edge();
    int unsigned cycle = ctl.cycle;
    bit req = vif.pwr_req === 1'b1;
    bit ack = vif.pwr_ack === 1'b1;
    bit run = vif.run === 1'b1;
    bit cs = vif.cs === 1'b1;
    bit in_reset = ctl.rst_n !== 1'b1;
    if (!started) begin
      if (in_reset) reset_edges++;
      started = reset_edges >= 2;
      if (!started) begin
        reset_before = in_reset;
        vif.rdata <= 'x;
        return;
      end
    end

    // Every output is quiet in the cycle after a reset edge
    if (reset_before && (vif.pwr_req !== 1'b0 || vif.run !== 1'b0 || vif.cs !== 1'b0 ||
                         vif.group !== '0 || vif.pair !== '0))
      violation("output active in reset");

    // Reset ends the power cycle and restores the register values. The cycle
    // before the first reset edge still belongs to the aborted measurement.
    if (in_reset) begin
      settle = PWR_SETTLE_RESET;
      off = PWR_OFF_RESET;
      gate = RO_GATE_RESET;
      if (req_before && power_cycles.size() > 0) power_cycles[$].aborted = 1'b1;
      if (!reset_before) abort_pending = 1'b1;
    end
    if (abort_pending && !req && !run && !cs && vif.group === '0 && vif.pair === '0) begin
      abort_pending = 1'b0;
      measuring = 1'b0;
      gate_done = 1'b0;
    end

    // Request and acknowledge edges
    if (req && !req_before) request_rise(cycle);
    if (!req && req_before) request_fall(cycle);
    if (ack && !ack_before) begin
      ack_rise_cycle = cycle;
      if (req_before && power_cycles.size() > 0) begin
        power_cycles[$].ack_rise = cycle;
        power_cycles[$].acknowledged = 1'b1;
      end
    end
    if (req || ack || in_reset) quiet = 0;
    else if (quiet != QUIET_NEVER) quiet++;

    if (run && cs) violation("o_ro_run and o_ro_cs high together");
    if (!abort_pending && !measuring && !run && (cs || vif.group !== '0 || vif.pair !== '0))
      violation($sformatf("output active without a measurement (cs %0b group %0d pair %0d)", cs,
                          vif.group, vif.pair));

    // Gate
    if (run && !run_before) run_rise(cycle);
    if (run) begin
      run_length++;
      if (measuring && !abort_pending && vif.group !== 8'(measures[$].group))
        violation($sformatf("o_ro_group changed to %0d in the gate of group %0d", vif.group,
                            measures[$].group));
    end
    if (!run && run_before && measuring) run_fall(cycle);

    // Count reads
    if (cs) read_access(cycle);
    else vif.rdata <= 'x;
    if (!abort_pending && !run && !cs && measuring && gate_done &&
        vif.group !== 8'(measures[$].group))
      violation($sformatf("o_ro_group changed to %0d before the read of pair %0d of group %0d",
                          vif.group, RO_PAIRS - 1, measures[$].group));

    req_before = req;
    ack_before = ack;
    run_before = run;
    reset_before = in_reset;
  endtask

  // The off-time holds after every fall of the request, whatever its cause
  task request_rise(int unsigned cycle);
    power_cycle_t record = '{default: 0};
    if (quiet < off)
      violation($sformatf("request rose after %0d cycles with the acknowledge low, PWR_OFF is %0d",
                          quiet, off));
    record.req_rise = cycle;
    record.first_measure = measures.size();
    power_cycles.push_back(record);
    req_rise_cycle = cycle;
    last_pair_seen = 1'b0;
  endtask

  // A power-down ends the last measurement, which must be read in full
  task request_fall(int unsigned cycle);
    int unsigned index = power_cycles.size() - 1;
    req_fall_cycle = cycle;
    if (power_cycles.size() == 0) return;
    power_cycles[index].req_fall = cycle;
    power_cycles[index].ended = 1'b1;
    if (power_cycles[index].aborted || abort_pending) return;
    if (measuring) violation($sformatf("request fell with %0d of %0d pairs of group %0d read",
                                       next_pair, RO_PAIRS, measures[$].group));
    measuring = 1'b0;
    if (power_cycles[index].measures > 0 && cycle - power_cycles[index].last_read != READ_TO_FALL)
      violation($sformatf("request fell %0d cycles after the last read, expected %0d",
                          cycle - power_cycles[index].last_read, READ_TO_FALL));
  endtask

  // Counters clear at the edge that first samples the gate high
  task run_rise(int unsigned cycle);
    measure_t record = '{default: 0};
    int unsigned index = power_cycles.size() - 1;
    if (measuring && !abort_pending)
      violation($sformatf("gate rose with %0d of %0d pairs of group %0d read", next_pair, RO_PAIRS,
                          measures[$].group));
    if (!powered || power_cycles.size() == 0 || !req_before) begin
      violation("gate rose with the array unpowered");
      measuring = 1'b0;
      run_length = 0;
      return;
    end
    if (power_cycles[index].measures == 0 && cycle < ack_rise_cycle + settle)
      violation($sformatf("first gate %0d cycles after the acknowledge, settle is %0d",
                          cycle - ack_rise_cycle, settle));
    if (last_pair_seen && cycle - last_pair_cycle < RUN_SPACING)
      violation($sformatf("gate rose %0d cycles after the read of pair %0d",
                          cycle - last_pair_cycle, RO_PAIRS - 1));
    if (vif.group >= SPEC_RO_GROUPS) violation($sformatf("gate of group %0d", vif.group));
    record.power_cycle = index;
    record.group = int'(vif.group);
    record.run_rise = cycle;
    measures.push_back(record);
    if (power_cycles[index].measures == 0) power_cycles[index].first_run = cycle;
    power_cycles[index].measures++;
    measuring = 1'b1;
    gate_done = 1'b0;
    next_pair = 0;
    run_length = 0;
    run_gate = gate;
    last_pair_seen = 1'b0;
  endtask

  // The gate length as measured sets the counts. It is checked against the gate in
  // force at the rise, because a reset in the first cycle after a full gate restores
  // RO_CTRL before this edge sees the fall.
  task run_fall(int unsigned cycle);
    measures[$].run_fall = cycle;
    measures[$].gate = run_length;
    if (run_length != (1 << run_gate))
      violation($sformatf("gate of group %0d high for %0d cycles, RO_CTRL.gate is %0d",
                          measures[$].group, run_length, run_gate));
    gate_end(measures[$].group, run_length);
    gate_done = 1'b1;
  endtask

  // Return the pair's counts one cycle after the read
  task read_access(int unsigned cycle);
    int unsigned pair = int'(vif.pair);
    if (!powered || vif.pwr_ack !== 1'b1 || vif.pwr_req !== 1'b1)
      violation("count read with the array unpowered");
    if (!measuring || !gate_done) begin
      if (!abort_pending) violation($sformatf("read of pair %0d without a finished gate", pair));
      vif.rdata <= 'x;
      return;
    end
    if (next_pair == 0) begin
      measures[$].first_read = cycle;
      if (cycle - measures[$].run_fall < RO_STOP)
        violation($sformatf("first read %0d cycles after the gate fell, the stop time is %0d",
                            cycle - measures[$].run_fall, RO_STOP));
    end
    if (pair != next_pair)
      violation($sformatf("read of pair %0d of group %0d, expected pair %0d", pair,
                          measures[$].group, next_pair));
    if (vif.group !== 8'(measures[$].group))
      violation($sformatf("read with o_ro_group %0d in the measurement of group %0d", vif.group,
                          measures[$].group));
    vif.rdata <= counts[pair];
    measures[$].reads++;
    measures[$].last_read = cycle;
    next_pair++;
    if (pair == RO_PAIRS - 1 || next_pair == RO_PAIRS) begin
      measures[$].complete = (next_pair == RO_PAIRS) && (pair == RO_PAIRS - 1);
      measuring = 1'b0;
      last_pair_seen = 1'b1;
      last_pair_cycle = cycle;
      power_cycles[$].last_read = cycle;
    end
  endtask

  // Measurements of power cycle index in group order, per_group each
  function void check_readout(string what, int unsigned index, int unsigned per_group);
    power_cycle_t record;
    int unsigned wrong = 0;
    int unsigned incomplete = 0;
    if (index >= power_cycles.size()) begin
      igp_check::require($sformatf("%s: RO power cycle %0d never seen", what, index), 1'b0);
      return;
    end
    record = power_cycles[index];
    igp_check::equal($sformatf("%s: RO measurements", what), record.measures,
                     SPEC_RO_GROUPS * per_group);
    for (int unsigned m = 0; m < record.measures; m++) begin
      measure_t entry = measures[record.first_measure+m];
      if (entry.group != m / per_group) wrong++;
      if (!entry.complete) incomplete++;
    end
    igp_check::equal($sformatf("%s: RO measurements out of group order", what), wrong, 0);
    igp_check::equal($sformatf("%s: RO measurements not read in full", what), incomplete, 0);
    $display("[%0d] %s: %0d RO measurements of %0d cycles, request high %0d cycles", ctl.cycle,
             what, record.measures, 1 << gate, record.req_fall - record.req_rise);
  endfunction
endclass
