// Top-level testbench classes

package orb_tb_pkg;

  import orb_model_pkg::*;

`include "orb_macsec_defs.vh"
  // Hash a readable seed name to a number
  function automatic int unsigned seed_hash(string name);
    int unsigned hash = 32'h811C9DC5;
    foreach (name[i]) hash = (hash ^ name[i]) * 32'h01000193;
    return hash;
  endfunction

  // Pick one of two strings; a conditional on literals of unequal length pads the shorter one
  function automatic string choose(bit condition, string yes, string no);
    return condition ? yes : no;
  endfunction

`include "orb_coverage.svh"
`include "orb_stream_agent.svh"
`include "orb_host.svh"
`include "orb_env.svh"
`include "orb_tests.svh"

endpackage
