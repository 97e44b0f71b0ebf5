// Shared constants, types and codes of the decoder.
package lbo_pkg;

  // BUILD SIZES
  localparam int N_MAX = lbo_cfg_pkg::N_MAX;
  localparam int M_MAX = lbo_cfg_pkg::M_MAX;
  localparam int N_OSD = lbo_cfg_pkg::N_OSD;  // OSD columns, width of the elimination
  localparam int L_MAX = lbo_cfg_pkg::L_MAX;  // schedule slots, 6 N_MAX / M_MAX
  localparam int COL_W = $clog2(N_MAX);  // column index
  localparam int ROW_W = $clog2(M_MAX);  // row index
  localparam int NCNT_W = COL_W + 1;  // column count, 0..N_MAX
  localparam int MCNT_W = ROW_W + 1;  // row count, 0..M_MAX
  localparam int OSD_COL_W = $clog2(N_OSD);  // sorted position of an OSD column
  localparam int OSD_CNT_W = OSD_COL_W + 1;  // OSD column count, 0..N_OSD
  localparam int VN_BANKS = M_MAX;  // column j in bank j mod M_MAX
  localparam int BANK_COLS = N_MAX / M_MAX;  // at index j div M_MAX
  localparam int BANK_IDX_W = (BANK_COLS > 1) ? $clog2(BANK_COLS) : 1;
  localparam int BANK_SLOT_W = 1 + BANK_IDX_W;  // {index, valid} of a bank in a slot
  localparam int NET_PORTS = M_MAX;  // Benes ports, equal to VN_BANKS
  localparam int NET_LOG = $clog2(NET_PORTS);
  localparam int NET_STAGES = 2 * NET_LOG - 1;
  localparam int NET_SWITCHES = NET_PORTS / 2;  // switches per stage
  localparam int NET_SWITCH_BITS = NET_STAGES * NET_SWITCHES;

  // CODE LIMITS
  localparam int ROW_WEIGHT_MAX = L_MAX;
  localparam int COL_WEIGHT_MAX = 6;
  localparam int SCHED_SLOTS = L_MAX;
  localparam int SLOT_W = $clog2(L_MAX + 1);  // schedule slot index and length
  localparam int ITER_MAX = 32;
  localparam int ITER_W = 6;  // 0..32
  localparam int LAMBDA_MAX = 16;
  localparam int LAMBDA_W = 5;  // 0..16
  localparam int ALPHA_MAX = 16;
  localparam int ALPHA_W = 5;  // 0..16 sixteenths
  localparam int EVALUATORS = 8;

  // NUMBER FORMATS
  localparam int PRIOR_W = 8;
  localparam int MSG_W = 7;
  localparam int MSG_MAX = 63;
  localparam int MAG_W = 6;
  localparam int POST_W = 10;
  localparam int SORT_BINS = 64;
  localparam int BIN_W = 6;
  localparam int SORT_SHIFT = 2;  // bin = clamp(post >>> 2, -32, 31) + 32
  localparam int COST_W = 18;  // signed candidate cost
  localparam int DELTA_W = PRIOR_W + 1;  // signed per-pivot-row cost delta
  localparam int SCORED_W = 12;  // candidates scored, 0..2517
  localparam int W2_PAIRS = LAMBDA_MAX * (LAMBDA_MAX - 1) / 2;  // 120
  localparam int W2_GROUPS = W2_PAIRS / EVALUATORS;  // 15
  localparam int FLIPS_MAX = 4;  // flipped columns in a result record
  localparam int ORDER_MAX = 4;  // exhaustive sweep order w
  localparam int ORDER_W = 3;  // PARAM3 field, 5..7 refused
  localparam int E_GROUPS_MAX = 315;  // exhaustive sweep groups, lambda 16, w 4

  // LAYERED SCHEDULE
  localparam int LAYERS_MAX = 8;  // G, layers of a layered bank
  localparam int LAYERS_W = 3;  // PARAM3 field, G - 1
  localparam int LAYER_BOUNDS = LAYERS_MAX - 1;  // PARAM4 boundaries B1..B7
  localparam int LAYER_BOUND_W = 9;  // check index, B8 = 512 implied

  // CLUSTER-LOCAL OSD
  localparam int CLUSTER_MAX = 8;  // live cluster ids
  localparam int CLUSTER_ID_W = 3;
  localparam int REC_FLIPS_MAX = 2 * CLUSTER_MAX;  // flipped columns in a result record

  // SOFT SYNDROMES
  localparam int SOFT_W = 8;  // signed readout byte per check
  localparam int MU_W = MAG_W;  // check reliability, 0..63
  localparam int MU_MAX = MSG_MAX;  // also the reliability of a hard check

  // TIME AND JOB LIMITS
  localparam int TIME_W = 64;
  localparam int JOB_ID_W = 16;
  localparam int DELAY_W = 16;
  localparam int DELAY_MAX = 65535;
  localparam int COLL_REF_W = DELAY_W + 1;  // cycles to the collision reference
  localparam int CUTOFF_LEAD = 8;  // P, cutoff at R - P
  localparam int LATE_MIN = 16;  // late when R < last beat time + LATE_MIN
  localparam int SLOTS = 2;
  localparam int SLOT_IDX_W = 1;
  localparam int TAG_W = 4;  // job tag on engine writes

  // PHASE TIMING, CYCLES
  localparam int ADMIT_LAT = 2;  // last beat to admission decision
  localparam int CP_FILL = 8;  // check pass = L + CP_FILL
  localparam int VP_FILL = 8;  // variable pass = L + VP_FILL
  // The sort takes S / 4 + SORT_FILL with S = max(N, N_OSD) rounded up to
  // a multiple of 8, the load N_OSD + 5 and the elimination N' + ELIM_FILL.
  localparam int SORT_FILL = 16;
  localparam int SORT_CYCLES_MAX = ((N_MAX > N_OSD) ? N_MAX : N_OSD) / 4 + SORT_FILL;
  localparam int LOAD_CYCLES = N_OSD + 5;
  localparam int ELIM_FILL = 4;  // elimination = N' + ELIM_FILL
  localparam int OSD0_CYCLES = 16;
  localparam int CS_LAT = 13;  // sweep start to merge of group 0
  localparam int HE_FILL = 7;  // H.e check = ceil(N/8) + HE_FILL

  // PORT AND PACKET SHAPES
  localparam int AXIS_W = 64;
  localparam int SYN_BEATS_MAX = (M_MAX + AXIS_W - 1) / AXIS_W;
  localparam int COR_BEATS_MAX = (N_MAX + AXIS_W - 1) / AXIS_W;
  localparam int BEAT_IDX_W = 7;  // o_cor_tuser, 0 = header
  localparam int SOFT_PER_BEAT = AXIS_W / SOFT_W;  // 8 checks per soft beat
  localparam int SOFT_BEATS_MAX = (M_MAX + SOFT_PER_BEAT - 1) / SOFT_PER_BEAT;
  localparam int FLIP_BEATS_MAX = SYN_BEATS_MAX;  // flip beats of a soft packet
  localparam int SYN_USER_W = JOB_ID_W + 3;  // job ID, the frame kind, START
  localparam int SYN_KIND_SOFT = JOB_ID_W;  // header TUSER bit, soft frame
  localparam int SYN_KIND_MAP = JOB_ID_W + 1;  // header TUSER bit, erasure map
  localparam int SYN_START = JOB_ID_W + 2;  // header TUSER bit, first window of a chain
  localparam int CTL_ADDR_W = 12;
  localparam int CTL_DATA_W = 32;
  localparam int TBL_ADDR_W = 20;
  localparam int TBL_DATA_W = 64;
  localparam int TBL_ID_W = 4;

  // TABLE PORT MAP, BYTE ADDRESSES WITHIN A BANK
  // A build above 512 columns has 256 KiB banks with the large map, the
  // others keep the 64 KiB map of release 1.4.
  localparam bit TBL_LARGE = N_MAX > 512;
  localparam int TBL_BANK_BIT = TBL_LARGE ? 18 : 16;
  localparam int TBL_OFFSET_W = TBL_BANK_BIT;
  localparam logic [TBL_OFFSET_W-1:0] TBL_PARAM_BASE = TBL_OFFSET_W'('h00000);
  localparam logic [TBL_OFFSET_W-1:0] TBL_ALPHA_BASE = TBL_OFFSET_W'(TBL_LARGE ? 'h00800 : 'h8000);
  localparam logic [TBL_OFFSET_W-1:0] TBL_PRIOR_BASE = TBL_OFFSET_W'('h01000);
  localparam logic [TBL_OFFSET_W-1:0] TBL_ADJ_BASE = TBL_OFFSET_W'(TBL_LARGE ? 'h08000 : 'h2000);
  localparam logic [TBL_OFFSET_W-1:0] TBL_SCHED_BASE = TBL_OFFSET_W'(TBL_LARGE ? 'h10000 : 'h3000);
  localparam logic [TBL_OFFSET_W-1:0] TBL_DENSE_BASE = TBL_OFFSET_W'(TBL_LARGE ? 'h20000 : 'h4000);
  localparam int PARAM_WORDS = 5;  // PARAM to PARAM5
  localparam int PRIOR_WORDS = N_MAX / 8;
  localparam int ADJ_WORDS = N_MAX;  // one word per column
  localparam int ADJ_UNIT = 8;  // words per write unit
  localparam int ADJ_FIELD_W = 10;  // {valid, row[8:0]}
  localparam int ADJ_ENTRY_W = COL_WEIGHT_MAX * ADJ_FIELD_W;  // 60
  localparam int DENSE_UNIT = (M_MAX + 63) / 64;  // words per column
  localparam int DENSE_WORDS = N_MAX * DENSE_UNIT;
  localparam int SCHED_SWITCH_WORDS = (NET_SWITCH_BITS + 63) / 64;
  localparam int SCHED_BANK_BASE = SCHED_SWITCH_WORDS * 64;  // bit offset
  localparam int SCHED_BANK_BITS = VN_BANKS * BANK_SLOT_W;
  localparam int SCHED_USED_WORDS = SCHED_SWITCH_WORDS + (SCHED_BANK_BITS + 63) / 64;
  localparam int SCHED_SLOT_WORDS = ((SCHED_USED_WORDS + 3) / 4) * 4;
  localparam int SCHED_BITS = SCHED_SLOT_WORDS * 64;
  localparam int SCHED_UNIT = 4;
  localparam int SCHED_WORDS = SCHED_SLOTS * SCHED_SLOT_WORDS;
  localparam int ALPHA_PER_WORD = 8;  // one byte per value
  localparam int ALPHA_WORDS = ITER_MAX / ALPHA_PER_WORD;
  localparam int ERASE_BEATS_MAX = (N_MAX + AXIS_W - 1) / AXIS_W;

  // STATUS CODES
  typedef enum logic [2:0] {
    ST_BP_CONVERGED = 3'd0,
    ST_SWEEP_COMPLETE = 3'd1,
    ST_SWEEP_PARTIAL = 3'd2,
    ST_OSD0 = 3'd3,
    ST_BP_HD = 3'd4,
    ST_OSD_INCONSISTENT = 3'd5
  } status_e;
  localparam int STATUS_CODES = 6;

  // ERROR RECORD REASONS
  typedef enum logic [3:0] {
    RSN_NONE = 4'd0,
    RSN_DISABLED = 4'd1,
    RSN_BANK_INVALID = 4'd2,
    RSN_FRAMING = 4'd3,
    RSN_FUTURE = 4'd4,
    RSN_BUSY = 4'd5,
    RSN_LATE = 4'd6,
    RSN_COLLISION = 4'd7,
    RSN_FLUSH_TIME = 4'd8,
    RSN_FLUSH_SW = 4'd9,
    RSN_MEM_SCHED = 4'd10,
    RSN_MEM_DENSE = 4'd11,
    RSN_MEM_ADJ = 4'd12,
    RSN_MEM_CSTORE = 4'd13,
    RSN_CHAIN = 4'd14
  } reason_e;
  localparam int REJECT_REASONS = 7;  // codes 1..7 have counters at 0x084, 14 its own

  // MEMORY PROTECTION
  localparam int ECC_DATA_W = 64;  // data bits of a full chunk
  localparam int ECC_CHECK_W = 8;
  localparam int ECC_CODE_W = ECC_DATA_W + ECC_CHECK_W;
  localparam int ECC_BIT_W = 7;  // codeword bit, 0..71
  localparam int MEM_ADDR_W = 12;  // word address in a capture
  localparam int MEM_CHUNK_W = 6;  // chunk of a word
  localparam int RAMS = 4;
  localparam int CSTORE_ENTRY_W = M_MAX + COL_W + PRIOR_W;
  localparam int CSTORE_WORD_W = EVALUATORS * CSTORE_ENTRY_W;
  localparam int CSTORE_CHUNKS = (CSTORE_WORD_W + ECC_DATA_W - 1) / ECC_DATA_W;

  typedef enum logic [1:0] {
    RAM_SCHED = 2'd0,
    RAM_DENSE = 2'd1,
    RAM_ADJ = 2'd2,
    RAM_CSTORE = 2'd3
  } ram_e;

  // FIRST ERROR OF ONE KIND IN A READ OR A RUN OF READS
  typedef struct packed {
    logic                   valid;
    logic [MEM_ADDR_W-1:0]  addr;
    logic [MEM_CHUNK_W-1:0] chunk;
    logic [ECC_BIT_W-1:0]   bit_pos;  // corrected bit, 0 for a UE
  } mem_err_t;

  // FLAGS OF A READ, OR GATHERED UP TO AN ACT
  typedef struct packed {
    mem_err_t ce;
    mem_err_t ue;
  } mem_flag_t;

  // MEMORY ERROR REPORT, SEQUENCER TO REGISTERS, ONE PER SLOT
  typedef struct packed {
    logic      ce;  // count and offer the CE
    logic      ue;  // count and offer the UE
    ram_e      ram;
    logic      bank;
    mem_flag_t flag;
  } mem_report_t;

  // ERROR INJECTION, REGISTERS TO THE RAM WRITERS
  typedef struct packed {
    logic                   armed;
    ram_e                   ram;
    logic                   bank;
    logic [MEM_CHUNK_W-1:0] chunk;
    logic [ECC_BIT_W-1:0]   bit0;
    logic [ECC_BIT_W-1:0]   bit1;
    logic                   two;
  } mem_inject_t;

  // SECDED PARITY-CHECK MATRIX, ONE COLUMN PER CODEWORD BIT
  // Data bits 0 to 55 take the weight-3 columns and data bits 56 to 63 the
  // eight smallest weight-5 columns, each in ascending order.
  function automatic logic [ECC_CODE_W-1:0][ECC_CHECK_W-1:0] ecc_columns();
    int weight3;
    int weight5;
    ecc_columns = '0;
    weight3 = 0;
    weight5 = 0;
    for (int v = 1; v < 2 ** ECC_CHECK_W; v++) begin
      if (($countones(v) == 3) && (weight3 < 56)) begin
        ecc_columns[weight3] = ECC_CHECK_W'(v);
        weight3++;
      end
      if (($countones(v) == 5) && (weight5 < ECC_DATA_W - 56)) begin
        ecc_columns[56+weight5] = ECC_CHECK_W'(v);
        weight5++;
      end
    end
    for (int i = 0; i < ECC_CHECK_W; i++) begin
      ecc_columns[ECC_DATA_W+i] = ECC_CHECK_W'(1 << i);
    end
  endfunction

  localparam logic [ECC_CODE_W-1:0][ECC_CHECK_W-1:0] ECC_H = ecc_columns();

  // BANK PARAMETERS, ONE TABLE WORD
  typedef struct packed {
    logic [LAMBDA_W-1:0] lambda;
    logic [ITER_W-1:0]   iters;
    logic [ALPHA_W-1:0]  alpha;
    logic [SLOT_W-1:0]   sched_len;
    logic [MCNT_W-1:0]   m;
    logic [NCNT_W-1:0]   n;
  } bank_param_t;

  // SECOND BANK PARAMETER WORD
  typedef struct packed {
    logic               asched;     // per-iteration scaling from the ALPHA table
    logic [PRIOR_W-1:0] erase_llr;  // prior of an erased column
    logic               erase;      // frames carry an erasure map
  } bank_param2_t;

  // THIRD BANK PARAMETER WORD
  typedef struct packed {
    logic                window;    // window bank, never with soft_syn
    logic [LAYERS_W-1:0] layers;    // G - 1, 0 is flooding
    logic                cluster;   // cluster-local OSD, never with osd_e
    logic [ ORDER_W-1:0] order;     // exhaustive sweep order w, 0..4
    logic                osd_e;     // exhaustive sweep in place of OSD-CS
    logic                soft_syn;  // frames carry one readout byte per check
  } bank_param3_t;

  // FOURTH BANK PARAMETER WORD, LAYER BOUNDARIES
  // Entry g - 1 holds B_g. Layer g is checks B_g to B_(g+1) - 1 with B_0 = 0,
  // and the last layer G - 1 runs from B_(G-1) to the end.
  typedef logic [LAYER_BOUNDS-1:0][LAYER_BOUND_W-1:0] bank_param4_t;

  // FIFTH BANK PARAMETER WORD, WINDOW FIELDS
  typedef struct packed {
    logic [MCNT_W-1:0] sh;  // shift rows of the carry, 0..M_MAX
    logic [NCNT_W-1:0] nc;  // commit columns, 1..N_MAX
  } bank_param5_t;

  // SCALING SCHEDULE, ALPHA OF VARIABLE PASS K AT INDEX K
  typedef logic [ITER_MAX-1:0][ALPHA_W-1:0] alpha_sched_t;

  // ERROR RECORD
  typedef struct packed {
    reason_e             reason;
    logic [JOB_ID_W-1:0] job_id;
    logic [TIME_W-1:0]   time_stamp;
  } err_rec_t;

  // COLUMN-TO-PIVOT-ROW MAP ENTRY
  typedef struct packed {
    logic             pivot;
    logic [ROW_W-1:0] row;
  } map_entry_t;

  // PIVOT COLUMN OF A ROW, AS KEPT IN THE SLOT RECORD
  typedef struct packed {
    logic             valid;
    logic [COL_W-1:0] col;
  } pivot_col_t;

  // COLUMN STORE ENTRY, A REDUCED NON-PIVOT COLUMN
  typedef struct packed {
    logic [M_MAX-1:0]   col;
    logic [COL_W-1:0]   idx;
    logic [PRIOR_W-1:0] weight;
  } cstore_entry_t;

  // ENGINE-TO-SLOT WRITE TAG
  typedef struct packed {
    logic [SLOT_IDX_W-1:0] slot;
    logic [TAG_W-1:0]      tag;
  } job_tag_t;

  // SLOT RECORD AS SEEN BY THE EGRESS
  typedef struct packed {
    logic                  busy;
    logic                  released;      // header sent
    logic [JOB_ID_W-1:0]   job_id;
    logic                  bank;
    logic                  soft_syn;      // bound bank had SOFT set at admission
    logic                  window;        // bound bank had WINDOW set at admission
    logic                  start;         // first window of a chain
    logic                  taken;         // syndrome has taken the carry
    logic [TIME_W-1:0]     release_time;
    logic [TIME_W-1:0]     capture_time;
    status_e               status;
    logic [ITER_W-1:0]     iters;
    logic [MCNT_W-1:0]     rank;
    logic [SCORED_W-1:0]   scored;
    logic [N_MAX-1:0]      hd;
    logic [M_MAX-1:0]      sol;
    logic [REC_FLIPS_MAX-1:0]            flip_valid;
    logic [REC_FLIPS_MAX-1:0][COL_W-1:0] flip_col;
    logic [M_MAX-1:0]      syndrome;      // s, the sign of a soft frame
    logic [M_MAX-1:0]      flips;         // syndrome flips of the result, 0 when hard
    logic                  mem_error;     // a UE stopped part of the work
  } slot_rec_t;

  // CORRECTION HEADER FIELDS
  localparam int HDR_JOB_LSB = 0;
  localparam int HDR_STATUS_LSB = 16;
  localparam int HDR_STATUS_W = 3;
  localparam int HDR_BANK_LSB = 19;
  localparam int HDR_MEM_LSB = 20;
  localparam int HDR_ITER_LSB = 21;
  localparam int HDR_RANK_LSB = 27;
  localparam int HDR_RANK_W = 9;  // 0..256
  localparam int HDR_SCORED_LSB = 36;
  localparam int HDR_CAPTURE_LSB = 48;

  // EFFECTIVE PRIOR
  // Every consumer of a prior reads it through these two functions, with the
  // ERASE and ERASE_LLR fields of its job's bank.
  function automatic logic [PRIOR_W-1:0] eff_prior(input logic [PRIOR_W-1:0] prior,
                                                   input logic erased, input logic erase,
                                                   input logic [PRIOR_W-1:0] erase_llr);
    return (erase && erased) ? erase_llr : prior;
  endfunction

  function automatic logic [N_MAX-1:0][PRIOR_W-1:0] eff_priors(
      input logic [N_MAX-1:0][PRIOR_W-1:0] prior, input logic [N_MAX-1:0] erased,
      input logic erase, input logic [PRIOR_W-1:0] erase_llr);
    for (int c = 0; c < N_MAX; c++) begin
      eff_priors[c] = eff_prior(prior[c], erased[c], erase, erase_llr);
    end
  endfunction

  function automatic logic [BIN_W-1:0] sort_bin(input logic signed [POST_W-1:0] post);
    logic signed [POST_W-1:0] shifted;
    shifted = post >>> SORT_SHIFT;
    if (shifted < -32) return '0;
    if (shifted > 31) return BIN_W'(63);
    return BIN_W'(shifted + 32);
  endfunction

endpackage
