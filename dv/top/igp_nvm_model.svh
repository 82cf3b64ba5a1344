// AHB-Lite NVM subordinate

class igp_nvm_model;
  typedef struct {
    int unsigned accept_cycle;
    int unsigned cycle;
    logic [31:0] addr;
    logic        write;
    logic [31:0] data;
    logic        error;
    logic [1:0]  trans;
    logic [2:0]  burst;
  } beat_t;

  virtual igp_ahb_if vif;
  virtual igp_ctl_if ctl;
  igp_rand rng;

  // Word-addressed contents, key = byte address / 4
  logic [31:0] mem[int unsigned];
  beat_t log[$];

  // Wait states per beat: fixed plus a random part
  int unsigned wait_fixed = 0;
  int unsigned wait_random = 0;

  // ERROR injection at one address (count < 0 means every time) or at one accepted beat
  bit err_addr_on = 1'b0;
  logic [31:0] err_addr = '0;
  int err_addr_left = 0;
  int err_beat = -1;

  // Counters
  int unsigned accepted = 0;
  int unsigned errors = 0;
  int unsigned read_beats = 0;
  int unsigned write_beats = 0;
  int unsigned last_read_cycle = 0;
  int unsigned last_write_cycle = 0;

  // Data phase in progress
  bit dp_active = 1'b0;
  logic [31:0] dp_addr;
  int unsigned dp_accept_cycle;
  logic dp_write;
  logic [1:0] dp_trans;
  logic [2:0] dp_burst;
  int unsigned dp_wait;
  bit dp_err;
  int unsigned dp_err_phase;

  function new(virtual igp_ahb_if vif, virtual igp_ctl_if ctl, logic [63:0] seed);
    this.vif = vif;
    this.ctl = ctl;
    rng = new(seed);
  endfunction

  function logic [31:0] read_word(logic [31:0] addr);
    if (!mem.exists(addr >> 2)) return 32'hxxxx_xxxx;
    return mem[addr>>2];
  endfunction

  function void write_word(logic [31:0] addr, logic [31:0] data);
    mem[addr>>2] = data;
  endfunction

  // Copy a record image into memory
  function void load_record(logic [31:0] base, ref logic [31:0] words[$]);
    foreach (words[k]) write_word(base + 4 * k, words[k]);
  endfunction

  function void flip_bit(logic [31:0] base, int unsigned word, int unsigned bit_index);
    logic [31:0] data = read_word(base + 4 * word);
    data[bit_index] = ~data[bit_index];
    write_word(base + 4 * word, data);
  endfunction

  task run();
    vif.hready <= 1'b1;
    vif.hresp  <= 1'b0;
    vif.hrdata <= 'x;
    forever begin
      @(posedge vif.clk);
      if (ctl.rst_n !== 1'b1) begin
        dp_active = 1'b0;
      end else if (vif.hready === 1'b1) begin
        if (dp_active) complete();
        if (vif.htrans[1] === 1'b1) accept();
        else dp_active = 1'b0;
      end else if (dp_err_phase == 0 && dp_wait > 0) begin
        dp_wait--;
      end
      drive();
    end
  endtask

  // Finish the data phase at this edge
  function void complete();
    beat_t beat;
    beat.cycle = ctl.cycle;
    beat.accept_cycle = dp_accept_cycle;
    beat.addr  = dp_addr;
    beat.write = dp_write;
    beat.error = dp_err;
    beat.trans = dp_trans;
    beat.burst = dp_burst;
    beat.data  = dp_write ? vif.hwdata : read_word(dp_addr);
    if (dp_err) begin
      errors++;
    end else if (dp_write) begin
      write_word(dp_addr, vif.hwdata);
      write_beats++;
      last_write_cycle = ctl.cycle;
    end else begin
      read_beats++;
      last_read_cycle = ctl.cycle;
    end
    log.push_back(beat);
  endfunction

  // Take the address phase sampled at this edge
  function void accept();
    dp_active = 1'b1;
    dp_addr = vif.haddr;
    dp_accept_cycle = ctl.cycle;
    dp_write = vif.hwrite;
    dp_trans = vif.htrans;
    dp_burst = vif.hburst;
    dp_wait = wait_fixed + rng.below(wait_random + 1);
    dp_err = 1'b0;
    dp_err_phase = 0;
    if (err_beat >= 0 && accepted == err_beat) dp_err = 1'b1;
    if (err_addr_on && vif.haddr == err_addr && err_addr_left != 0) begin
      dp_err = 1'b1;
      if (err_addr_left > 0) err_addr_left--;
    end
    accepted++;
  endfunction

  // Ready, response and read data for the next cycle
  task drive();
    if (!dp_active) begin
      vif.hready <= 1'b1;
      vif.hresp  <= 1'b0;
      vif.hrdata <= 'x;
    end else if (dp_wait > 0) begin
      vif.hready <= 1'b0;
      vif.hresp  <= 1'b0;
      vif.hrdata <= 'x;
    end else if (dp_err && dp_err_phase == 0) begin
      vif.hready <= 1'b0;
      vif.hresp  <= 1'b1;
      vif.hrdata <= 'x;
      dp_err_phase = 1;
    end else if (dp_err && dp_err_phase == 1) begin
      vif.hready <= 1'b1;
      vif.hresp  <= 1'b1;
      vif.hrdata <= 'x;
      dp_err_phase = 2;
    end else begin
      vif.hready <= 1'b1;
      vif.hresp  <= 1'b0;
      vif.hrdata <= dp_write ? 32'hxxxx_xxxx : read_word(dp_addr);
    end
  endtask

  // Check that the beats from log entry first moved the whole record in order
  function void check_record_bursts(string what, logic [31:0] base, logic write, int unsigned first,
                                    int unsigned expected_errors);
    logic [31:0] burst_start = base;
    int unsigned burst_index = 0;
    int unsigned beat_in_burst = 0;
    int unsigned seen_errors = 0;
    int unsigned bad = 0;
    int unsigned length;
    logic [2:0] kind;
    for (int unsigned i = first; i < log.size(); i++) begin
      beat_t beat = log[i];
      length = (burst_index < SPEC_RECORD_WORDS / 16) ? 16 : 8;
      kind = (length == 16) ? HBURST_INCR16 : HBURST_INCR8;
      if (beat.write !== write || beat.burst !== kind) bad++;
      if (beat_in_burst == 0) begin
        if (beat.trans !== HTRANS_NONSEQ || beat.addr !== burst_start) bad++;
      end else begin
        if (beat.trans !== HTRANS_SEQ || beat.addr !== burst_start + 4 * beat_in_burst) bad++;
      end
      if (bad != 0) begin
        igp_check::require($sformatf("%s: beat %0d at %08h is out of order (burst %0d beat %0d)",
                                     what, i - first, beat.addr, burst_index, beat_in_burst), 1'b0);
        return;
      end
      if (beat.error) begin
        seen_errors++;
        beat_in_burst = 0;
      end else if (beat_in_burst + 1 == length) begin
        beat_in_burst = 0;
        burst_index++;
        burst_start += 4 * length;
      end else begin
        beat_in_burst++;
      end
    end
    igp_check::equal({what, ": bursts moved"}, burst_index, SPEC_RECORD_WORDS / 16 + 1);
    igp_check::equal({what, ": ERROR responses"}, seen_errors, expected_errors);
  endfunction
endclass
