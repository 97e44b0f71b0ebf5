// Build sizes of the layout build.
package lbo_cfg_pkg;

  localparam int N_MAX = 128;  // variable columns
  localparam int M_MAX = 64;  // checks
  localparam int N_OSD = 128;  // OSD columns
  localparam int L_MAX = 12;  // schedule slots

endpackage
