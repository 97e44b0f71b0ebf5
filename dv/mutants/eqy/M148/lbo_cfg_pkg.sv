// Build sizes of the elimination proof.
package lbo_cfg_pkg;

  localparam int N_MAX = 16;  // variable columns
  localparam int M_MAX = 4;  // checks
  localparam int N_OSD = 8;  // OSD columns
  localparam int L_MAX = 24;  // schedule slots

endpackage
