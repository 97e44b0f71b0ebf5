// One syndrome frame as the source sends it.
class lbo_tb_frame;

  typedef enum {
    FRAME_GOOD,
    TLAST_ON_HEADER,
    TLAST_EARLY,
    TLAST_MISSING
  } fault_e;

  int unsigned     job_id;
  bit              capture_fixed;  // capture time given, else header time minus lag
  longint unsigned capture;
  int              lag = 4;
  bit [255:0]      syndrome;
  int              beats = 1;
  bit [4095:0]     erase_map;  // column c on bit c
  int              map_beats;  // erasure beats after the syndrome beats
  bit              soft_frame;  // syndrome beats carry one readout byte per check
  bit [2047:0]     soft_values;  // check i in bits 8i+7:8i
  bit              kind_forced;  // send kind_soft and kind_map instead of the real kind
  bit              kind_soft;
  bit              kind_map;
  bit              start;  // first window of a chain
  fault_e          fault = FRAME_GOOD;
  int              gap;  // idle cycles before the header
  int              beat_gap_max;  // idle cycles between beats, drawn up to this
  bit              at_once;  // header without waiting for the end of reset

  // FILLED BY THE SOURCE
  longint unsigned t_header;
  longint unsigned t_last;
  bit              sent;
  bit              aborted;

  function new(int unsigned job_id = 0, bit [255:0] syndrome = '0, int beats = 1);
    this.job_id   = job_id;
    this.syndrome = syndrome;
    this.beats    = beats;
  endfunction

  // Kind bits of the header beat, the real kind unless forced
  function bit [1:0] kind();
    if (kind_forced) return {kind_map, kind_soft};
    return {map_beats > 0, soft_frame};
  endfunction

  function bit [lbo_pkg::SYN_USER_W-1:0] header_user();
    return {start, kind(), 16'(job_id)};
  endfunction

endclass
