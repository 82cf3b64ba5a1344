// PUF SRAM and power switch model

class igp_puf_model;
  typedef enum int {
    PUF_CELLS,
    PUF_ZERO,
    PUF_STUCK,
    PUF_FIXED
  } mode_e;

  // One power cycle at the ports. Cycle numbers are ctl.cycle as read at the edge
  // that ends the cycle, so a request high from cycle rise to cycle fall - 1 was
  // high for fall - rise cycles.
  typedef struct {
    int unsigned req_rise;
    int unsigned ack_rise;
    int unsigned first_read;
    int unsigned last_read;
    int unsigned reads;
    int unsigned writes;
    int unsigned last_write;
    int unsigned req_fall;
    bit          acknowledged;
    bit          ended;
    bit          aborted;
    bit          retained;
  } power_cycle_t;

  // One write at the ports
  typedef struct {
    int unsigned power_cycle;
    int unsigned cycle;
    logic [7:0]  addr;
    logic [31:0] data;
  } write_t;

  localparam int unsigned RETENTION_DEFAULT = 200;
  localparam int unsigned QUIET_NEVER = 32'hffff_ffff;
  localparam int unsigned READ_TO_WRITE = 2;
  localparam int unsigned READ_TO_FALL = 2;
  localparam bit AGE_ENABLE_RESET = 1'b1;
  localparam int unsigned AGE_DWELL_RESET = 0;

  virtual igp_puf_if vif;
  virtual igp_ctl_if ctl;

  // Cell one-probabilities, 16-bit fixed point, and the power-up draw
  logic [15:0] prob[CELLS];
  logic [63:0] prng = 64'h1;
  logic [31:0] state[SPEC_PUF_WORDS];
  mode_e mode = PUF_CELLS;
  logic [31:0] stuck_word = 32'h5a5a_c3c3;
  logic [31:0] fixed[SPEC_PUF_WORDS];

  // Power switch behaviour, delays in ns so the edges fall anywhere in a cycle.
  // A non-zero spread adds 0 to spread ns in steps of 0.1 ns at every power-up.
  real on_delay = 41.3;
  real off_delay = 23.7;
  int unsigned spread_tenths = 400;
  igp_rand rng;
  bit ack_never = 1'b0;
  bit ack_hold = 1'b0;
  bit powered = 1'b0;

  // The array keeps its contents this long after the acknowledge falls
  int unsigned retention_cycles = RETENTION_DEFAULT;

  // Acknowledges the block did not ask for, off unless a test calls free_ack or sets
  // late_cycles. free_ack raises the acknowledge by itself (a glitch of the switch)
  // for a number of sampling edges. With late_cycles non-zero the next request gets
  // no answer while it is high: the acknowledge rises late_cycles cycles after the
  // request rose, whatever the request does by then, and stays high for late_hold
  // edges. Either way the edges lie FREE_EDGE_NS after a rising clock edge, so every
  // edge samples a settled value, and vif.ack_free is high from the rise until the
  // first edge that samples the fall. The array is powered while the acknowledge is
  // high, as for a readout, but such a power-up is not counted in powerups.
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
  bit age_enable = AGE_ENABLE_RESET;
  int unsigned age_dwell = AGE_DWELL_RESET;

  // Observations
  int unsigned powerups = 0;
  int unsigned retained_powerups = 0;
  int unsigned readouts_done = 0;
  int unsigned reads = 0;
  int unsigned next_addr = 0;
  int unsigned req_rise_cycle = 0;
  int unsigned req_fall_cycle = 0;
  int unsigned ack_rise_cycle = 0;
  int unsigned ack_fall_cycle = 0;
  int unsigned first_read_cycle = 0;
  power_cycle_t power_cycles[$];
  write_t writes[$];

  // Port history between edges. The ports are defined from the second reset edge on.
  int unsigned reset_edges = 0;
  bit started = 1'b0;
  bit req_before = 1'b0;
  bit ack_before = 1'b0;
  bit ever_powered = 1'b0;
  int unsigned quiet = QUIET_NEVER;

  // Reads and writes of the current power cycle
  bit read_seen[SPEC_PUF_WORDS];
  bit written[SPEC_PUF_WORDS];
  logic [31:0] read_value[SPEC_PUF_WORDS];
  int unsigned read_cycle[SPEC_PUF_WORDS];

  // Powered cycles of every cell at its power-up value and at its complement
  logic [31:0] powerup_value[SPEC_PUF_WORDS];
  int unsigned since[SPEC_PUF_WORDS];
  int unsigned powered_edges = 0;
  int unsigned cycle_value[CELLS];
  int unsigned cycle_complement[CELLS];
  int unsigned total_value[CELLS];
  int unsigned total_complement[CELLS];
  int unsigned balance_readouts = 0;
  int unsigned unbalanced_readouts = 0;

  function new(virtual igp_puf_if vif, virtual igp_ctl_if ctl);
    this.vif = vif;
    this.ctl = ctl;
    rng = new(64'h5eed_0f90_1700_0001);
    foreach (prob[i]) prob[i] = 16'h8000;
    clear_balance();
  endfunction

  // Load one probability a line, cell 0 first
  function void load_prob(string path);
    int fd;
    int count;
    int unsigned index = 0;
    logic [15:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open SRAM probabilities %s", path);
    while (!$feof(fd) && index < CELLS) begin
      count = $fscanf(fd, "%h\n", value);
      if (count == 1) begin
        prob[index] = value;
        index++;
      end
    end
    $fclose(fd);
    if (index != CELLS) $fatal(1, "%s holds %0d cells, expected %0d", path, index, CELLS);
  endfunction

  // Return one readout at every power-up, one word a line, word 0 first
  function void load_fixed(string path);
    logic [31:0] words[$];
    igp_read_words(path, words);
    if (words.size() != SPEC_PUF_WORDS)
      $fatal(1, "%s holds %0d words, expected %0d", path, words.size(), SPEC_PUF_WORDS);
    foreach (fixed[word]) fixed[word] = words[word];
    mode = PUF_FIXED;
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

  // Draw a fresh power-up state, one draw per cell in cell order
  function void power_up_state();
    logic [63:0] draw;
    for (int unsigned word = 0; word < SPEC_PUF_WORDS; word++) begin
      case (mode)
        PUF_ZERO: state[word] = '0;
        PUF_STUCK: state[word] = stuck_word;
        PUF_FIXED: state[word] = fixed[word];
        default: begin
          for (int unsigned bit_index = 0; bit_index < PUF_WORD_W; bit_index++) begin
            draw = step();
            state[word][bit_index] = (draw[63:48] < prob[word*PUF_WORD_W+bit_index]);
          end
        end
      endcase
    end
  endfunction

  // Tell a power cycle that a zeroize ends it, so its end is not held to a full readout
  function void note_abort();
    if (req_before && power_cycles.size() > 0) power_cycles[$].aborted = 1'b1;
  endfunction

  // Register writes that change what a readout must look like
  function void set_age(bit enable, int unsigned dwell);
    age_enable = enable;
    age_dwell = dwell;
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
      power_up();
      vif.pwr_ack = 1'b1;
      powered = 1'b1;

      // Hold power until the request falls and the test releases it
      while (vif.pwr_req === 1'b1) @(vif.pwr_req);
      while (ack_hold) @(posedge vif.clk);
      #(off_delay + 0.1 * rng.below(spread_tenths + 1));
      power_down();
      vif.pwr_ack = 1'b0;
      powered = 1'b0;
    end
  endtask

  // Answer the request that has just risen late_cycles cycles after its rise: the
  // first edge that samples the acknowledge high ends cycle r + late_cycles, r being
  // the first cycle with the request high. free_ack raises it in the cycle after the
  // edge it is called at, so it is called at the edge that ends r + late_cycles - 2.
  task automatic late_ack();
    int unsigned delay = late_cycles;
    late_cycles = 0;
    if (delay < 2) $fatal(1, "PUF late acknowledge of %0d cycles", delay);
    @(posedge vif.clk);
    free_request_cycle = ctl.cycle;
    repeat (delay - 2) @(posedge vif.clk);
    free_ack(late_hold);
  endtask

  // Drive the acknowledge high by itself, from FREE_EDGE_NS after the next rising edge
  // for exactly high edges, and return at the first edge that samples it low. The
  // cycles of the first edge that samples it high and of the first that samples it
  // low are free_rise_cycle and free_fall_cycle.
  task automatic free_ack(int unsigned high);
    if (high == 0) $fatal(1, "PUF free acknowledge of zero cycles");
    @(posedge vif.clk);
    #(FREE_EDGE_NS);
    vif.ack_free = 1'b1;
    power_up_array();
    vif.pwr_ack = 1'b1;
    powered = 1'b1;
    @(posedge vif.clk);
    free_rise_cycle = ctl.cycle;
    repeat (high - 1) @(posedge vif.clk);
    #(FREE_EDGE_NS);
    vif.pwr_ack = 1'b0;
    powered = 1'b0;
    ack_fall_cycle = ctl.cycle;
    ever_powered = 1'b1;
    @(posedge vif.clk);
    free_fall_cycle = ctl.cycle;
    vif.ack_free = 1'b0;
    free_acks++;
    ->free_done;
    $display("[%0d] PUF SRAM acknowledge high by itself from cycle %0d, low from cycle %0d",
             ctl.cycle, free_rise_cycle, free_fall_cycle);
  endtask

  // A power-up of a readout
  function void power_up();
    power_up_array();
    powerups++;
  endfunction

  // Return the retained array inside the retention time, a fresh draw after it
  function void power_up_array();
    if (ever_powered && ctl.cycle - ack_fall_cycle < retention_cycles) begin
      retained_powerups++;
      if (power_cycles.size() > 0) power_cycles[$].retained = 1'b1;
      $display("[%0d] PUF SRAM powered up %0d cycles after it was switched off, contents kept",
               ctl.cycle, ctl.cycle - ack_fall_cycle);
    end else begin
      power_up_state();
    end
    next_addr = 0;
    foreach (state[word]) begin
      powerup_value[word] = state[word];
      since[word] = powered_edges;
    end
    foreach (cycle_value[cell_index]) begin
      cycle_value[cell_index] = 0;
      cycle_complement[cell_index] = 0;
    end
  endfunction

  // Close the balance of the readout and start the retention time
  function void power_down();
    int unsigned unbalanced = 0;
    foreach (state[word]) flush_word(word);
    foreach (cycle_value[cell_index]) begin
      if (cycle_complement[cell_index] < cycle_value[cell_index]) unbalanced++;
      total_value[cell_index] += cycle_value[cell_index];
      total_complement[cell_index] += cycle_complement[cell_index];
    end
    balance_readouts++;
    if (unbalanced > 0) unbalanced_readouts++;
    ack_fall_cycle = ctl.cycle;
    ever_powered = 1'b1;
    if (next_addr == SPEC_PUF_WORDS) readouts_done++;
  endfunction

  // Add the powered cycles since the word last changed to its cells
  function void flush_word(int unsigned word);
    int unsigned span = powered_edges - since[word];
    logic [31:0] differ = state[word] ^ powerup_value[word];
    since[word] = powered_edges;
    for (int unsigned bit_index = 0; bit_index < PUF_WORD_W; bit_index++) begin
      int unsigned cell_index = word * PUF_WORD_W + bit_index;
      if (differ[bit_index] === 1'b1) cycle_complement[cell_index] += span;
      else cycle_value[cell_index] += span;
    end
  endfunction

  function void clear_balance();
    foreach (total_value[cell_index]) begin
      total_value[cell_index] = 0;
      total_complement[cell_index] = 0;
    end
    balance_readouts = 0;
    unbalanced_readouts = 0;
  endfunction

  // Cells that held their power-up value longer than its complement since the clear
  function int unsigned unbalanced_cells();
    int unsigned count = 0;
    foreach (total_value[cell_index]) if (total_complement[cell_index] < total_value[cell_index]) count++;
    return count;
  endfunction

  // Every cell held its complement at least as long as its power-up value, summed
  // over the readouts since the clear
  function void check_balance(string what);
    int unsigned count = unbalanced_cells();
    int unsigned margin = QUIET_NEVER;
    igp_check::require($sformatf("%s: balance checked with the SRAM still powered", what),
                       !powered);
    igp_check::require($sformatf("%s: no readout since the balance was cleared", what),
                       balance_readouts > 0);
    foreach (total_value[cell_index]) begin
      if (total_complement[cell_index] >= total_value[cell_index] &&
          total_complement[cell_index] - total_value[cell_index] < margin)
        margin = total_complement[cell_index] - total_value[cell_index];
    end
    $display("[%0d] %s: %0d readouts, %0d cells unbalanced, smallest margin %0d cycles",
             ctl.cycle, what, balance_readouts, count, margin);
    igp_check::require($sformatf("%s: %0d of %0d cells held their power-up value longer than %s",
                                 what, count, CELLS, "its complement"), count == 0);
  endfunction

  // The same for every readout on its own
  function void check_balance_each(string what);
    igp_check::require($sformatf("%s: no readout since the balance was cleared", what),
                       balance_readouts > 0);
    igp_check::require($sformatf("%s: %0d of %0d readouts left a cell unbalanced", what,
                                 unbalanced_readouts, balance_readouts), unbalanced_readouts == 0);
  endfunction

  // Watch the ports at every edge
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
    if (!started) begin
      if (ctl.rst_n !== 1'b1) reset_edges++;
      started = reset_edges >= 2;
      if (!started) begin
        vif.rdata <= 'x;
        return;
      end
    end

    // Reset ends the power cycle and restores the register values
    if (ctl.rst_n !== 1'b1) begin
      settle = PWR_SETTLE_RESET;
      off = PWR_OFF_RESET;
      age_enable = AGE_ENABLE_RESET;
      age_dwell = AGE_DWELL_RESET;
      if (req_before && power_cycles.size() > 0) power_cycles[$].aborted = 1'b1;
    end
    if (ack) powered_edges++;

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

    // Cycles with the request and the acknowledge both low, counted again from reset
    if (req || ack || ctl.rst_n !== 1'b1) quiet = 0;
    else if (quiet != QUIET_NEVER) quiet++;

    // Port access
    if (vif.cs === 1'b1 && vif.we === 1'b1) begin
      vif.rdata <= 'x;
      write_access(cycle);
    end else if (vif.cs === 1'b1) begin
      read_access(cycle);
    end else begin
      vif.rdata <= 'x;
    end
    req_before = req;
    ack_before = ack;
  endtask

  // The off-time holds after every fall of the request, whatever its cause
  task request_rise(int unsigned cycle);
    power_cycle_t record = '{default: 0};
    if (quiet < off)
      igp_check::require($sformatf(
                         "PUF power request rose after %0d cycles with the acknowledge low, PWR_OFF is %0d",
                         quiet,
                         off
                         ), 1'b0);
    record.req_rise = cycle;
    power_cycles.push_back(record);
    req_rise_cycle = cycle;
    foreach (read_seen[word]) begin
      read_seen[word] = 1'b0;
      written[word] = 1'b0;
    end
  endtask

  // Close a power cycle and hold a full readout to its writes and request timing
  task request_fall(int unsigned cycle);
    int unsigned index = power_cycles.size() - 1;
    power_cycle_t record;
    req_fall_cycle = cycle;
    if (power_cycles.size() == 0) return;
    power_cycles[index].req_fall = cycle;
    power_cycles[index].ended = 1'b1;
    record = power_cycles[index];
    if (record.aborted || !record.acknowledged) return;
    if (record.reads != SPEC_PUF_WORDS) begin
      igp_check::require($sformatf("PUF power cycle %0d: request fell after %0d reads", index,
                                   record.reads), 1'b0);
    end else if (age_enable) begin
      igp_check::equal($sformatf("PUF power cycle %0d: writes", index), record.writes, SPEC_PUF_WORDS);
      if (record.writes == SPEC_PUF_WORDS)
        igp_check::equal($sformatf("PUF power cycle %0d: request cycles after the last write",
                                   index), cycle - record.last_write - 1,
                         held_cycles(record) + age_dwell);
    end else begin
      igp_check::equal($sformatf("PUF power cycle %0d: writes with anti-aging off", index),
                       record.writes, 0);
      igp_check::equal($sformatf("PUF power cycle %0d: request fall after the last read", index),
                       cycle - record.last_read, READ_TO_FALL);
    end
  endtask

  // H, the cycles from the first request-high cycle to the last write, both included
  static function int unsigned held_cycles(power_cycle_t record);
    return record.last_write - record.req_rise + 1;
  endfunction

  // Return the addressed word one cycle after the read
  task read_access(int unsigned cycle);
    int unsigned index = power_cycles.size() - 1;
    logic [7:0] addr = vif.addr;
    if (!powered || vif.pwr_ack !== 1'b1 || power_cycles.size() == 0) begin
      vif.rdata <= 'x;
      return;
    end
    if (next_addr == 0) begin
      first_read_cycle = cycle;
      power_cycles[index].first_read = cycle;
      if (cycle < ack_rise_cycle + settle)
        igp_check::require($sformatf(
                           "PUF read %0d cycles after the acknowledge, settle is %0d",
                           cycle - ack_rise_cycle,
                           settle
                           ), 1'b0);
    end
    if (addr !== 8'(next_addr))
      igp_check::require($sformatf("PUF read of word %0d, expected word %0d", addr, next_addr),
                         1'b0);
    if (addr < SPEC_PUF_WORDS) begin
      vif.rdata <= state[addr];
      read_seen[addr] = 1'b1;
      read_value[addr] = state[addr];
      read_cycle[addr] = cycle;
    end else begin
      vif.rdata <= 'x;
    end
    power_cycles[index].reads++;
    power_cycles[index].last_read = cycle;
    next_addr++;
    reads++;
  endtask

  // Take a write while powered, flagging any that is not the complement of its word
  task write_access(int unsigned cycle);
    int unsigned index = power_cycles.size() - 1;
    logic [7:0] addr = vif.addr;
    logic [31:0] data = vif.wdata;
    writes.push_back('{index, cycle, addr, data});
    if (!powered || vif.pwr_ack !== 1'b1 || power_cycles.size() == 0) begin
      igp_check::require($sformatf("PUF write of word %0d with the SRAM unpowered", addr), 1'b0);
      return;
    end
    if (addr >= SPEC_PUF_WORDS) begin
      igp_check::require($sformatf("PUF write of word %0d outside the array", addr), 1'b0);
      return;
    end
    power_cycles[index].writes++;
    power_cycles[index].last_write = cycle;
    if (written[addr])
      igp_check::require($sformatf("PUF word %0d written twice in power cycle %0d", addr, index),
                         1'b0);
    if (!read_seen[addr]) begin
      igp_check::require($sformatf("PUF word %0d written before it was read", addr), 1'b0);
    end else begin
      if (data !== ~read_value[addr])
        igp_check::require($sformatf("PUF word %0d written with %08h, its read data was %08h", addr,
                                     data, read_value[addr]), 1'b0);
      if (cycle != read_cycle[addr] + READ_TO_WRITE)
        igp_check::require($sformatf("PUF word %0d written %0d cycles after its read, expected %0d",
                                     addr, cycle - read_cycle[addr], READ_TO_WRITE), 1'b0);
    end
    written[addr] = 1'b1;

    // The write takes effect at this edge
    flush_word(addr);
    state[addr] = data;
  endtask
endclass
