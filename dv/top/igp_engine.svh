// Crypto engine on one sideload port

class igp_engine;
  typedef struct {
    int unsigned  cycle;
    logic         err;
    logic [255:0] key;
  } ack_t;

  virtual igp_sl_if vif;
  virtual igp_ctl_if ctl;
  int unsigned port;
  int unsigned acks = 0;
  int unsigned last_ack_cycle = 0;
  bit loop_stop = 1'b0;
  ack_t history[$];
  localparam int unsigned ACK_LIMIT = 1000;

  function new(virtual igp_sl_if vif, virtual igp_ctl_if ctl, int unsigned port);
    this.vif  = vif;
    this.ctl  = ctl;
    this.port = port;
  endfunction

  task idle();
    vif.req[port]  <= 1'b0;
    vif.slot[port] <= '0;
  endtask

  // Request a slot and wait for the acknowledge, latency counted from the driving edge
  task automatic fetch(input logic [2:0] slot, output logic err, output logic [255:0] key,
                       output int unsigned latency);
    int unsigned start;

    // Keep the request low in the cycle after the last acknowledge
    if (vif.req[port] === 1'b1) @(posedge vif.clk);
    start = ctl.cycle;
    vif.req[port]  <= 1'b1;
    vif.slot[port] <= slot;
    do begin
      @(posedge vif.clk);
      if (ctl.cycle - start > ACK_LIMIT) $fatal(1, "sideload port %0d never acknowledged", port);
    end while (vif.ack[port] !== 1'b1);
    err = vif.err[port];
    key = vif.key[port];
    latency = ctl.cycle - start;
    last_ack_cycle = ctl.cycle;
    acks++;
    history.push_back('{cycle: ctl.cycle, err: err, key: key});

    // Drop the request in the cycle after the acknowledge
    vif.req[port] <= 1'b0;
  endtask

  // Fetch and compare with the expected outcome
  task automatic fetch_check(input string what, input logic [2:0] slot, input logic expected_err,
                             input logic [255:0] expected_key,
                             input int unsigned expected_latency = 0);
    logic err;
    logic [255:0] key;
    int unsigned latency;
    fetch(slot, err, key, latency);
    igp_check::equal($sformatf("%s: port %0d slot %0d error", what, port, slot), err,
                     expected_err);
    igp_check::equal($sformatf("%s: port %0d slot %0d key", what, port, slot), key,
                     expected_err ? 256'h0 : expected_key);
    if (expected_latency != 0)
      igp_check::equal($sformatf("%s: port %0d latency", what, port), latency, expected_latency);
  endtask

  // Request again and again until told to stop, keeping every acknowledge
  task automatic fetch_loop(input logic [2:0] slot);
    logic err;
    logic [255:0] key;
    int unsigned latency;
    history.delete();
    loop_stop = 1'b0;
    while (!loop_stop) begin
      fetch(slot, err, key, latency);
      @(posedge vif.clk);
    end
  endtask
endclass
