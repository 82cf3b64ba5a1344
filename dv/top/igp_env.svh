// Testbench environment: models, register helpers and command flow

class igp_env;
  virtual igp_ctl_if ctl;
  igp_apb_driver apb;
  igp_puf_model puf;
  igp_ro_model ro;
  igp_nvm_model nvm;
  igp_entropy_source ent;
  igp_engine engine[NUM_PORTS];
  igp_expect exp;

  logic [31:0] nvm_base = 32'h0004_0000;
  int unsigned result_cycle = 0;
  int unsigned irq_rise_cycle = 0;
  int unsigned last_served = NUM_PORTS - 1;
  virtual igp_sl_if sl;
  int unsigned command_limit = 200000;
  localparam logic [11:0] AGE_CTRL_ADDR = 12'h050;
  localparam logic [31:0] RO_CTRL_RESET = {3'h0, RO_CLASS0_MAX_RESET, 4'h0, RO_GATE_RESET, 7'h0,
                                           RO_SOURCE_RESET};
  localparam logic [31:0] RO_CTRL_FIELDS = 32'h1fff_0f01;

  // RO_CTRL as the test last wrote it
  logic [31:0] ro_ctrl = RO_CTRL_RESET;

  // Sideload arbitration reference: requests outstanding, the edge that first
  // sampled each, and the acknowledges to other ports during its wait
  localparam int unsigned SL_LONE_EDGES = 2;
  localparam int unsigned SL_MOST_WAITED = NUM_PORTS - 1;
  bit sl_outstanding[NUM_PORTS];
  int unsigned sl_first_seen[NUM_PORTS];
  int unsigned sl_waited[NUM_PORTS];
  bit sl_alone[NUM_PORTS];
  bit sl_drop[NUM_PORTS];
  int unsigned sl_acks_checked = 0;
  int unsigned sl_lone_checked = 0;
  int unsigned sl_longest_wait = 0;

  function new(virtual igp_ctl_if ctl, virtual igp_apb_if apb_vif, virtual igp_ahb_if ahb_vif,
               virtual igp_puf_if puf_vif, virtual igp_ro_if ro_vif, virtual igp_ent_if ent_vif,
               virtual igp_sl_if sl_vif);
    this.ctl = ctl;
    this.sl = sl_vif;
    apb = new(apb_vif, ctl);
    puf = new(puf_vif, ctl);
    ro = new(ro_vif, ctl);
    nvm = new(ahb_vif, ctl, 64'h0bad_5eed_1234_5678);
    ent = new(ent_vif, ctl, 64'h0e47_0b1e_5eed_0001);
    foreach (engine[p]) engine[p] = new(sl_vif, ctl, p);
    exp = new();
  endfunction

  // Start every model with idle inputs
  task start();
    ctl.rst_n <= 1'b0;
    ctl.cg_test_en <= 1'b0;
    ctl.zeroize_window <= 1'b0;
    apb.idle();
    foreach (engine[p]) engine[p].idle();
    puf.run();
    ro.run();
    fork
      ent.run();
      nvm.run();
      monitor();
    join_none
  endtask

  // Note interrupt edges and check every sideload acknowledge
  task monitor();
    logic irq_before = 1'b0;
    logic rst_n_before = 1'b0;
    foreach (sl_outstanding[p]) begin
      sl_outstanding[p] = 1'b0;
      sl_drop[p] = 1'b0;
    end
    forever begin
      @(posedge ctl.clk);
      if (ctl.rst_n !== 1'b1) ro_ctrl = RO_CTRL_RESET;
      if (ctl.irq === 1'b1 && irq_before !== 1'b1) irq_rise_cycle = ctl.cycle;
      irq_before = ctl.irq;

      // The block takes the reset one cycle after the port, so the edge after a reset
      // cycle still finds the arbiter in reset
      check_sideload(ctl.rst_n !== 1'b1 || rst_n_before !== 1'b1);
      rst_n_before = ctl.rst_n;
    end
  endtask

  // Check the acknowledge of the cycle before this edge against the arbitration
  // rules: round-robin from the port after the one served last, among requests
  // first sampled at least two edges before, a lone request acknowledged in the
  // cycle after the edge that follows its first sampling, and at most three other
  // acknowledges while a request waits.
  function void check_sideload(bit in_reset);
    int unsigned edge_index = ctl.cycle;
    int winner = -1;
    int expected = -1;
    int unsigned waiting = 0;
    if (in_reset) begin
      foreach (sl_outstanding[p]) begin
        sl_outstanding[p] = 1'b0;
        sl_drop[p] = 1'b0;
      end
      last_served = NUM_PORTS - 1;
      return;
    end

    // Acknowledge of the previous cycle
    for (int unsigned p = 0; p < NUM_PORTS; p++) if (sl.ack[p] === 1'b1) winner = p;
    if (winner >= 0) begin
      for (int unsigned k = 1; k <= NUM_PORTS; k++) begin
        int unsigned q = (last_served + k) % NUM_PORTS;
        if (sl_outstanding[q] && sl_first_seen[q] + SL_LONE_EDGES <= edge_index) begin
          expected = q;
          break;
        end
      end
      igp_check::require($sformatf("sideload: port %0d acknowledged, port %0d expected after %0d",
                                   winner, expected, last_served), winner == expected);
      if (sl_outstanding[winner]) begin
        igp_check::require($sformatf("sideload: port %0d waited %0d other acknowledges", winner,
                                     sl_waited[winner]), sl_waited[winner] <= SL_MOST_WAITED);
        if (sl_waited[winner] > sl_longest_wait) sl_longest_wait = sl_waited[winner];
        if (sl_alone[winner]) begin
          igp_check::equal($sformatf("sideload: lone request on port %0d, edges to its acknowledge",
                                     winner), edge_index - sl_first_seen[winner], SL_LONE_EDGES);
          sl_lone_checked++;
        end
      end
      for (int unsigned q = 0; q < NUM_PORTS; q++) begin
        if (sl_outstanding[q] && q != winner) begin
          sl_waited[q]++;
          sl_alone[q] = 1'b0;
        end
      end
      sl_outstanding[winner] = 1'b0;
      sl_drop[winner] = 1'b1;
      last_served = winner;
      sl_acks_checked++;
    end

    // Requests first sampled at this edge. The engine lowers its request in the
    // cycle after the acknowledge, so that cycle holds no new request.
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p == winner) continue;
      if (sl_drop[p]) begin
        sl_drop[p] = 1'b0;
        continue;
      end
      if (sl.req[p] === 1'b1 && !sl_outstanding[p]) begin
        sl_outstanding[p] = 1'b1;
        sl_first_seen[p] = edge_index;
        sl_waited[p] = 0;
        sl_alone[p] = 1'b1;
      end
    end
    foreach (sl_outstanding[p]) if (sl_outstanding[p]) waiting++;
    if (waiting > 1) foreach (sl_alone[p]) sl_alone[p] = 1'b0;
  endfunction

  task cycles(int unsigned count);
    repeat (count) @(posedge ctl.clk);
  endtask

  // Hold reset for a number of cycles, then release it at an edge
  task reset(int unsigned count = 8);
    ctl.rst_n <= 1'b0;
    cycles(count);
    ctl.rst_n <= 1'b1;
    @(posedge ctl.clk);
  endtask

  // Wait for the wipe that follows every reset
  task wait_wipe();
    logic [31:0] status;
    int unsigned start = ctl.cycle;
    do begin
      apb.read(REG_STATUS, status);
      if (ctl.cycle - start > 5000) $fatal(1, "wipe never ended");
    end while (igp_regs::wipe_busy(status));
  endtask

  // Configuration writes need STATUS.busy low
  task wait_idle();
    logic [31:0] status;
    int unsigned start = ctl.cycle;
    do begin
      apb.read(REG_STATUS, status);
      if (ctl.cycle - start > 20000) $fatal(1, "STATUS.busy never fell");
    end while (igp_regs::busy(status));
  endtask

  // Timing registers and record base. The off-time stays at its reset value unless a
  // test asks for less, because the SRAM model keeps its contents for 200 cycles.
  task configure(int unsigned settle = 16, int unsigned off = PWR_OFF_RESET,
                 int unsigned timeout = 1000);
    wait_idle();
    apb.write(REG_NVM_BASE, nvm_base);
    apb.write(REG_PWR_SETTLE, settle);
    apb.write(REG_PWR_OFF, off);
    apb.write(REG_PWR_TIMEOUT, timeout);
    apb.write(REG_INTR_ENABLE, 32'h1 << INTR_RESULT);
    puf.settle = settle;
    puf.off = off;
    ro.settle = settle;
    ro.off = off;
  endtask

  // Write AGE_CTRL, returning PSLVERR. The SRAM model follows only an accepted write.
  task automatic write_age(input bit enable, input int unsigned dwell, output logic slverr,
                           input logic [3:0] strobes = 4'hf);
    logic [31:0] unused;
    logic [31:0] value = {16'(dwell), 15'h0, enable};
    apb.access(1'b1, AGE_CTRL_ADDR, value, strobes, 3'b001, unused, slverr);
    if (slverr === 1'b0) begin
      logic [15:0] kept = 16'(puf.age_dwell);
      if (strobes[0]) puf.age_enable = enable;
      if (strobes[2]) kept[7:0] = value[23:16];
      if (strobes[3]) kept[15:8] = value[31:24];
      puf.age_dwell = kept;
    end
  endtask

  // Write an RO register, returning PSLVERR. The RO model follows only an accepted
  // RO_CTRL write, with the byte strobes applied.
  task automatic write_ro(input logic [11:0] addr, input logic [31:0] value, output logic slverr,
                          input logic [3:0] strobes = 4'hf);
    logic [31:0] unused;
    apb.access(1'b1, addr, value, strobes, 3'b001, unused, slverr);
    if (slverr === 1'b0 && addr == REG_RO_CTRL) begin
      for (int unsigned b = 0; b < 4; b++) if (strobes[b]) ro_ctrl[8*b+:8] = value[8*b+:8];
      ro_ctrl &= RO_CTRL_FIELDS;
      ro.gate = int'(ro_ctrl[11:8]);
    end
  endtask

  // Select the response source and the gate exponent, class0_max unchanged
  task automatic select_source(input bit ro_source, input int unsigned gate = RO_GATE_MIN);
    logic slverr;
    logic [31:0] value = ro_ctrl;
    value[0] = ro_source;
    value[11:8] = 4'(gate);
    wait_idle();
    write_ro(REG_RO_CTRL, value, slverr);
    igp_check::equal($sformatf("PSLVERR of RO_CTRL %08h", value), slverr, 1'b0);
  endtask

  // Stage a label, eight words
  task write_label(logic [255:0] label);
    for (int unsigned i = 0; i < 8; i++) apb.write(REG_LABEL0 + 12'(4 * i), label[32*i+:32]);
  endtask

  // Push a command, returning PSLVERR
  task automatic push(input logic [3:0] opcode, input logic [2:0] slot, input logic [3:0] parent,
                      input logic [3:0] policy, output logic slverr);
    logic [31:0] unused;
    apb.access(1'b1, REG_CMD, igp_regs::cmd(opcode, slot, parent, policy), 4'hf, 3'b001,
               unused, slverr);
  endtask

  // Wait for the result interrupt, pop the result and clear the interrupt
  task automatic wait_result(output logic [31:0] result, input int unsigned limit = 0);
    int unsigned start = ctl.cycle;
    if (limit == 0) limit = command_limit;
    while (ctl.irq !== 1'b1) begin
      @(posedge ctl.clk);
      if (ctl.cycle - start > limit) $fatal(1, "no result within %0d cycles", limit);
    end
    result_cycle = ctl.cycle;
    apb.read(REG_RESULT, result);
    apb.write(REG_INTR_STATE, 32'h1 << INTR_RESULT);
  endtask

  // Run one command and check its result word
  task automatic command(input string what, input logic [3:0] opcode, input logic [2:0] slot,
                         input logic [3:0] parent, input logic [3:0] policy,
                         input logic [7:0] expected, output logic [31:0] result);
    logic slverr;
    push(opcode, slot, parent, policy, slverr);
    igp_check::equal({what, ": push refused"}, slverr, 1'b0);
    wait_result(result);
    igp_check::equal({what, ": result valid"}, result[31], 1'b1);
    igp_check::equal({what, ": result opcode"}, result[11:8], opcode);
    igp_check::equal({what, ": result status"}, result[7:0], expected);
    $display("[%0d] %s: status %02h", ctl.cycle, what, result[7:0]);
  endtask

  task automatic enroll(input string what, input logic [7:0] expected);
    logic [31:0] result;
    command(what, OP_ENROLL, 3'd0, 4'd0, 4'd0, expected, result);
  endtask

  task automatic reconstruct(input string what, input logic [7:0] expected);
    logic [31:0] result;
    command(what, OP_RECONSTRUCT, 3'd0, 4'd0, 4'd0, expected, result);
  endtask

  task automatic derive(input string what, input logic [2:0] slot, input logic [3:0] parent,
                        input logic [3:0] policy, input logic [255:0] label,
                        input logic [7:0] expected);
    logic [31:0] result;
    write_label(label);
    command(what, OP_DERIVE, slot, parent, policy, expected, result);
  endtask

  // Load the record of a case into NVM
  task load_record(string path);
    logic [31:0] words[$];
    igp_read_words(path, words);
    if (words.size() != SPEC_RECORD_WORDS) $fatal(1, "%s holds %0d words", path, words.size());
    nvm.load_record(nvm_base, words);
  endtask

  // Compare the record in NVM with the expected record
  task check_record(string what, string path);
    logic [31:0] words[$];
    int unsigned wrong = 0;
    igp_read_words(path, words);
    foreach (words[k]) begin
      if (nvm.read_word(nvm_base + 4 * k) !== words[k]) begin
        if (wrong < 8)
          $display("%s: word %0d expected %08h seen %08h", what, k, words[k],
                   nvm.read_word(nvm_base + 4 * k));
        wrong++;
      end
    end
    igp_check::equal({what, ": record words differing"}, wrong, 0);
  endtask

  // Select a device and place the PRNG and entropy stream for the next command
  task use_readout(string name);
    puf.seed(exp.get({name, ".seed"}));
    ro.seed(exp.get({name, ".seed"}));
    ent.seek(exp.get_int({name, ".entropy_at"}));
  endtask

  task check_vault(string what, logic [31:0] expected);
    apb.read_check({what, ": VAULT_STATUS"}, REG_VAULT_STATUS, expected);
  endtask

  // Every port gets an error acknowledge and no key for every slot
  task check_no_keys(string what);
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++)
      for (int unsigned p = 0; p < NUM_PORTS; p++)
        engine[p].fetch_check(what, 3'(slot), 1'b1, 256'h0);
  endtask

  task check_alert(string what, int unsigned cause);
    logic [31:0] data;
    apb.read(REG_ALERT_CAUSE, data);
    igp_check::equal({what, ": ALERT_CAUSE"}, data[3:0], 4'(unsigned'(1) << cause));
    igp_check::equal({what, ": o_alert_recov"}, ctl.alert_recov, 1'b1);
    apb.read(REG_INTR_STATE, data);
    igp_check::equal({what, ": INTR_STATE.alert"}, data[INTR_ALERT], 1'b1);

    // Clear the cause and the interrupt
    apb.write(REG_ALERT_CLEAR, 32'hf);
    apb.write(REG_INTR_STATE, 32'h1 << INTR_ALERT);
    apb.read_check({what, ": ALERT_CAUSE after clear"}, REG_ALERT_CAUSE, 32'h0, 32'hf);
    cycles(1);
    igp_check::equal({what, ": o_alert_recov after clear"}, ctl.alert_recov, 1'b0);
  endtask
endclass
