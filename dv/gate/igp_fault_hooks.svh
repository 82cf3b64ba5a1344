// Fault hooks for a netlist

  // A netlist keeps none of the hierarchical names that the fault test forces or
  // reads, so this file stands in for the one in dv/top. It is found first through
  // the include path. The wipe flag, the response peeks and the engine peeks stay
  // unknown, so that no check on them can pass here, and a fault request, an engine
  // deposit or a response watch stops the run.
  // The decode checks of each reconstruct are skipped and counted as skipped.
  igp_fault_if fault (.clk(clk));

  always @(negedge clk) begin
    fault.secret_set = 'x;
    fault.kdf_last_lane = 1'bx;
    fault.keccak_mode = 'x;
    fault.keccak_lane = 1'bx;
    fault.raw_word = 'x;
    fault.enc_done = 1'bx;
    fault.gmd_done = 1'bx;
    fault.hlp_done = 1'bx;
    fault.kc_done = 1'bx;
    fault.feed_transfer = 1'bx;
    fault.gmd_start = 1'bx;
    fault.cand_read = 1'bx;
    fault.datapath_clear = 1'bx;
    fault.flag_state = 'x;
    fault.decode_peeks = 1'b0;
    fault.pka_run = 1'bx;
    fault.pka_busy = 1'bx;
    fault.pka_clock = 1'bx;
    fault.pka_set = 'x;
    fault.pka_codes = 'x;
    if (fault.served != fault.requests) $fatal(1, "fault requests need the RTL, not a netlist");
    if (fault.secret_watch === 1'b1) $fatal(1, "response peeks need the RTL, not a netlist");
    if (fault.attest_served != fault.attest_requests) $fatal(1, "engine deposits need the RTL, not a netlist");
  end
