// Build sizes of the full build.
package lbo_cfg_pkg;

  localparam int N_MAX = 4096;  // variable columns
  localparam int M_MAX = 256;  // checks
  localparam int N_OSD = 512;  // OSD columns
  localparam int L_MAX = 96;  // schedule slots

endpackage
