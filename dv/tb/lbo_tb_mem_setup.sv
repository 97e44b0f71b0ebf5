// Code of a memory test in bank 1 and the values its tests derive from it.
class lbo_tb_mem_setup;

  lbo_tb_case         c;
  bit         [255:0] hard;  // a syndrome on which BP does not converge
  int                 column;  // a random column below N
  int                 full;  // D of a complete decode
  int                 nb;  // correction beats
  int                 check_len;  // cycles of the H.e check

endclass
