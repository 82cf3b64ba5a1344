// Entropy source with a variable latency per word

class igp_entropy_source;
  virtual igp_ent_if vif;
  virtual igp_ctl_if ctl;
  logic [31:0] words[$];
  int unsigned position = 0;
  int unsigned delivered = 0;
  int unsigned last_cycle = 0;
  int unsigned latency_max = 3;
  int unsigned countdown = 0;
  igp_rand rng;

  // A test withholds the acknowledge of one stream word, -1 for none, until it clears
  // hold_word. held_cycles counts the cycles the request waited on it.
  int hold_word = -1;
  int unsigned held_cycles = 0;

  function new(virtual igp_ent_if vif, virtual igp_ctl_if ctl, logic [63:0] seed);
    this.vif = vif;
    this.ctl = ctl;
    rng = new(seed);
  endfunction

  function void load(string path);
    igp_read_words(path, words);
    $display("entropy: %0d words from %s", words.size(), path);
  endfunction

  function logic [31:0] word(int unsigned index);
    if (index >= words.size()) return 32'hxxxx_xxxx;
    return words[index];
  endfunction

  function bit held();
    return hold_word >= 0 && position == unsigned'(hold_word);
  endfunction

  // Move to a word of the stream between commands
  task seek(int unsigned index);
    position = index;
    vif.data <= word(index);
  endtask

  task run();
    vif.ready <= 1'b0;
    vif.data  <= word(position);
    countdown = rng.below(latency_max + 1);
    forever begin
      @(posedge vif.clk);
      if (vif.ack === 1'b1) begin
        // One word moved at this edge
        if (position >= words.size()) $fatal(1, "entropy stream exhausted at word %0d", position);
        position++;
        delivered++;
        last_cycle = ctl.cycle;
        countdown = rng.below(latency_max + 1);
        vif.data  <= word(position);
        vif.ready <= (countdown == 0) && !held();
      end else if (held()) begin
        if (vif.req === 1'b1) held_cycles++;
        vif.ready <= 1'b0;
      end else if (vif.req === 1'b1 && vif.ready !== 1'b1) begin
        if (countdown > 0) countdown--;
        vif.ready <= (countdown == 0);
      end
    end
  endtask
endclass
