package fb_two_pkg;
  import fb_pkg::*;
  import fb_tb_pkg::*;

  // LINE MODEL OF BOTH SOCKETS
  import "DPI-C" function void two_select(input int slice);
  import "DPI-C" function void two_home(input int home, input longint first_unit, input longint units);
  import "DPI-C" function void two_gateway(input int slice, input int agent);
  import "DPI-C" function void two_allow_errors(input int allow);
  import "DPI-C" function int two_count(input int what);
  import "DPI-C" function int two_holds(input int slice, input int agent, input longint line);

  `include "fb_two_env.svh"
  `include "fb_two_tests.svh"
endpackage
