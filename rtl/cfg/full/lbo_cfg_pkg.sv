// Build sizes of the full build.
package lbo_cfg_pkg;

  localparam int N_MAX = 512;  // variable columns
  localparam int M_MAX = 256;  // checks

endpackage
