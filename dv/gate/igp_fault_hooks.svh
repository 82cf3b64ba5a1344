// Fault hooks for a netlist

  // A netlist keeps none of the hierarchical names that the fault test forces or
  // reads, so this file stands in for the one in dv/top. It is found first through
  // the include path. The wipe flag stays unknown, and a fault request stops the run.
  igp_fault_if fault (.clk(clk));

  always @(negedge clk) begin
    if (fault.served != fault.requests) $fatal(1, "fault requests need the RTL, not a netlist");
  end
