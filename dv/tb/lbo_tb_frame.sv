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
  bit [511:0]      erase_map;  // column c on bit c
  int              map_beats;  // erasure beats after the syndrome beats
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

endclass
