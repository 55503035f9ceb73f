package trg_pkg;

  // widths
  localparam int SYM_W = 8;
  localparam int CSYM_W = 10;
  localparam int PH_W = 12;
  localparam int NCO_W = 24;
  localparam int SEQ_W = 16;
  localparam int MAG_W = 12;
  localparam int CS_W = 11;
  localparam int IDX_W = 5;
  localparam int SLOPE_W = 20;
  localparam int POW_W = 24;

  // algorithm constants
  localparam int PILOT_AMP = 36;
  localparam int FMAX = 22369;
  localparam int K_FO = 24;
  localparam int K_FLAG = 8;
  localparam int ZERO_IDX = 16;

  // blind phase search arithmetic
  localparam int BPS_GRID = 4;
  localparam int BPS_RED_W = 8;
  localparam int BPS_COEF_SHIFT = 6;
  localparam int BPS_ERR_MAX = 15;
  localparam int LOOP_FRAC = 15;

  // register map
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CTRL = 12'h004;
  localparam logic [11:0] ADDR_STATUS = 12'h008;
  localparam logic [11:0] ADDR_FREQ = 12'h00C;
  localparam logic [11:0] ADDR_MODE = 12'h010;
  localparam logic [11:0] ADDR_BPS = 12'h014;
  localparam logic [11:0] ADDR_LFSR_TAPS = 12'h018;
  localparam logic [11:0] ADDR_SEED_X = 12'h01C;
  localparam logic [11:0] ADDR_SEED_Y = 12'h020;
  localparam logic [11:0] ADDR_LOOP = 12'h024;
  localparam logic [11:0] ADDR_LOOP_INIT = 12'h028;
  localparam logic [11:0] ADDR_LOCK = 12'h02C;
  localparam logic [11:0] ADDR_SLIP = 12'h030;
  localparam logic [11:0] ADDR_SLIPS_X = 12'h040;
  localparam logic [11:0] ADDR_SLIPS_Y = 12'h044;
  localparam logic [11:0] ADDR_CORR_X = 12'h048;
  localparam logic [11:0] ADDR_CORR_Y = 12'h04C;
  localparam logic [11:0] ADDR_LOSSES = 12'h050;
  localparam logic [11:0] ADDR_SUPERFRAMES = 12'h054;
  localparam logic [11:0] ADDR_PILOT_POWER = 12'h060;
  localparam logic [11:0] ADDR_ERROR_POWER = 12'h064;
  localparam logic [31:0] ID_VALUE = 32'h5452_4743;

  // field encodings
  typedef enum logic [1:0] {
    FMT_QPSK  = 2'd0,
    FMT_16QAM = 2'd1,
    FMT_64QAM = 2'd2,
    FMT_RSVD  = 2'd3
  } fmt_e;

  typedef enum logic [1:0] {
    EST_PILOT     = 2'd0,
    EST_PILOT_BPS = 2'd1,
    EST_BLIND     = 2'd2,
    EST_RSVD      = 2'd3
  } est_e;

  typedef enum logic [1:0] {
    SPACING_32   = 2'd0,
    SPACING_64   = 2'd1,
    SPACING_128  = 2'd2,
    SPACING_RSVD = 2'd3
  } spacing_e;

  typedef enum logic [1:0] {
    WINDOW_16   = 2'd0,
    WINDOW_32   = 2'd1,
    WINDOW_64   = 2'd2,
    WINDOW_RSVD = 2'd3
  } window_e;

  // configuration carried by every word
  typedef struct packed {
    fmt_e        fmt;
    est_e        est;
    spacing_e    spacing;
    logic [6:0]  offset;
    logic        pol_avg;
    logic        phases16;
    logic        sliding;
    window_e     window;
    logic        joint;
    logic        loop_en;
    logic [3:0]  gain_p;
    logic [3:0]  gain_i;
    logic [23:0] loop_init;
    logic [3:0]  win_log2;
    logic [2:0]  err_shift;
    logic [7:0]  loss_run;
    logic [7:0]  lock_run;
    logic [11:0] floor;
  } word_cfg_t;

  localparam word_cfg_t CFG_DEFAULT = '{
    fmt: FMT_16QAM,
    est: EST_PILOT_BPS,
    spacing: SPACING_32,
    offset: 7'd0,
    pol_avg: 1'b1,
    phases16: 1'b1,
    sliding: 1'b1,
    window: WINDOW_32,
    joint: 1'b1,
    loop_en: 1'b1,
    gain_p: 4'd5,
    gain_i: 4'd10,
    loop_init: 24'd0,
    win_log2: 4'd6,
    err_shift: 3'd2,
    loss_run: 8'd4,
    lock_run: 8'd4,
    floor: 12'd32
  };

  localparam logic [31:0] TAPS_DEFAULT = 32'h4800_0000;
  localparam logic [31:0] SEED_X_DEFAULT = 32'h0000_0001;
  localparam logic [31:0] SEED_Y_DEFAULT = 32'h0000_ACE1;

  // decoded fields
  function automatic int spacing_log2(spacing_e spacing);
    case (spacing)
      SPACING_32: return 5;
      SPACING_64: return 6;
      default: return 7;
    endcase
  endfunction

  function automatic fmt_e fmt_eff(fmt_e fmt);
    return (fmt == FMT_RSVD) ? FMT_64QAM : fmt;
  endfunction

  function automatic est_e est_eff(est_e est);
    return (est == EST_RSVD) ? EST_BLIND : est;
  endfunction

  function automatic int window_log2(window_e window);
    case (window)
      WINDOW_16: return 4;
      WINDOW_32: return 5;
      default: return 6;
    endcase
  endfunction

  function automatic logic [6:0] offset_eff(logic [6:0] offset, spacing_e spacing);
    return offset & 7'((1 << spacing_log2(spacing)) - 1);
  endfunction

  // sizes that depend on the lane count
  function automatic int nslot(int lanes);
    return (lanes >= 32) ? lanes / 32 : 1;
  endfunction

  function automatic int la_interp(int lanes);
    return 1 + 254 / lanes;
  endfunction

  function automatic int la_bps(int lanes);
    int sliding_words;
    int block_words;
    if (lanes >= 64) return 1;
    sliding_words = 1 + 30 / lanes;
    block_words = 64 / lanes - 1;
    return (sliding_words > block_words) ? sliding_words : block_words;
  endfunction

  function automatic int la_slip(int lanes);
    return 1 + 254 / lanes;
  endfunction

  // stage of each unit boundary, counted in registers from the input port
  localparam int ST_SLOT = 2;
  localparam int ST_EST = 11;
  localparam int ST_SLOPE = 13;

  function automatic int st_coarse(int lanes);
    return ST_EST + 5 + la_interp(lanes);
  endfunction

  function automatic int st_fine(int lanes);
    return st_coarse(lanes) + 7 + la_bps(lanes);
  endfunction

  function automatic int st_quad(int lanes);
    return st_fine(lanes) + 3 + la_slip(lanes);
  endfunction

  function automatic int latency(int lanes);
    return st_quad(lanes) + 3;
  endfunction

  // loop reinitialization delay in words, longer than the path from the loop to the lock machine
  function automatic int k_lock(int lanes);
    return latency(lanes) + 16;
  endfunction

  // register effects of a word land this many clocks after its output stage
  localparam int EVENT_DELAY = 4;

endpackage
