// Stand-in for the brd_term ports that the top-level testbench probes. A flat
// netlist has no unit ports, so both are held low, and a test that waits for
// attempt starts or stops cannot run on a netlist.
module brd_gls_term_probe;
  logic term_sched_start = 1'b0;
  logic term_sched_stop = 1'b0;
endmodule

bind brd_top brd_gls_term_probe u_term ();
