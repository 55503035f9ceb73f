package trg_unit_pkg;

  localparam int MAX_LANES = 256;
  localparam int MAX_SLOTS = MAX_LANES / 32;

  typedef bit [2*MAX_LANES*20-1:0] sym_t;
  typedef bit [MAX_LANES-1:0] pilot_t;
  typedef bit [2*MAX_SLOTS*2-1:0] pval_t;
  typedef bit [2*MAX_SLOTS*12-1:0] pmag_t;
  typedef bit [2*MAX_LANES*5-1:0] idx_t;
  typedef bit [27:0] counts_t;

  import "DPI-C" function chandle trg_unit_new(int kind, int lanes, int delay, int seed, string test);

  import "DPI-C" function void trg_unit_drive(
    chandle unit, output int rst_n, output int valid, output int sof, output int framed,
    output int restart, output int cut_after, output int seq, output int fmt, output int est,
    output int spacing, output int offset, output int pol_avg, output int phases16,
    output int sliding, output int window, output int joint, output int floor_value,
    output sym_t sym, output pilot_t pilot, output pval_t pval, output pmag_t pmag,
    output pmag_t pphase, output idx_t idx, output pval_t pquad);

  import "DPI-C" function int trg_unit_sample(
    chandle unit, int rst_n, int valid, int sof, int framed, int restart, int cut_after, int fmt,
    int est, int spacing, int offset, int pol_avg, int phases16, int sliding, int window, int joint,
    int floor_value, input sym_t sym, input pilot_t pilot, input pval_t pval, input pmag_t pmag,
    input pmag_t pphase, input idx_t idx, input pval_t pquad, int out_valid, input idx_t out_idx, input pval_t out_pquad,
    input idx_t out_rot, int out_slip, int event_valid, int event_seq, input counts_t counts);

  import "DPI-C" function int trg_unit_finish(chandle unit, int need_combos);

endpackage
