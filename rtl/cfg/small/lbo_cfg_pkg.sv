// Build sizes of the small build.
package lbo_cfg_pkg;

  localparam int N_MAX = 128;  // variable columns
  localparam int M_MAX = 32;  // checks
  localparam int N_OSD = 64;  // OSD columns
  localparam int L_MAX = 24;  // schedule slots

endpackage
