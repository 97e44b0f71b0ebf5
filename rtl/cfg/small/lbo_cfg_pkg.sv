// Build sizes of the small build.
package lbo_cfg_pkg;

  localparam int N_MAX = 64;  // variable columns
  localparam int M_MAX = 32;  // checks

endpackage
