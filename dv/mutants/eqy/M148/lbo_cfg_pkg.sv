// Build sizes of the elimination proof.
package lbo_cfg_pkg;

  localparam int N_MAX = 8;  // variable columns
  localparam int M_MAX = 4;  // checks

endpackage
