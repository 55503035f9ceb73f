package trg_monitor_pkg;
  import trg_dpi_pkg::*;
  import trg_scoreboard_pkg::*;

  localparam int ADDR_MODE = 'h010;
  localparam int ADDR_BPS = 'h014;
  localparam bit [31:0] MODE_DEFAULT = 32'h0000_0045;
  localparam bit [31:0] BPS_DEFAULT = 32'h0000_0017;
  localparam int BPS_COMBOS = 144;

  // what a test exercised, counted in framed words unless named otherwise
  typedef struct {
    longint              words;
    longint              format[4];
    longint              est[4];
    longint              spacing[4];
    longint              pol_avg[2];
    longint              phases[2];
    longint              averaging[2];
    longint              window[4];
    longint              joint[2];
    bit [BPS_COMBOS-1:0] bps;
    longint              gaps;
    longint              gaps_bps;
    longint              commits;
    longint              commits_changed;
    longint              commits_traffic;
    longint              resets_datapath;
    longint              resets_register;
    longint              slips_x;
    longint              slips_y;
    longint              lock_lost;
    longint              lock_gained;
    bit [31:0]           rotation[4];
  } cover_t;

  // the falling edge shows what the next rising edge will sample
  class trg_monitor;
    virtual trg_tb_if        vif;
    trg_scoreboard           board;

    // the active set follows the model's commits, so it needs no design signal
    cover_t                  seen;
    bit               [31:0] active_mode       = MODE_DEFAULT;
    bit               [31:0] active_bps        = BPS_DEFAULT;
    bit                      framed;
    bit                      streaming;
    int                      idle;
    bit                      last_bps_word;
    bit                      last_rst_n        = 1'b1;
    bit                      last_presetn      = 1'b1;
    bit                      presetn_released;
    bit                      last_lock;

    function new(virtual trg_tb_if vif, trg_scoreboard board);
      this.vif   = vif;
      this.board = board;
    endfunction

    task run();
      edge_t       s;
      int unsigned commits_before;
      forever begin
        @(negedge vif.clk);
        s.rst_n     = vif.rst_n;
        s.presetn   = vif.presetn;
        s.psel      = vif.psel;
        s.penable   = vif.penable;
        s.pwrite    = vif.pwrite;
        s.paddr     = vif.paddr;
        s.pwdata    = vif.pwdata;
        s.pstrb     = vif.pstrb;
        s.prdata    = vif.prdata;
        s.pready    = vif.pready;
        s.pslverr   = vif.pslverr;
        s.in_valid  = vif.in_valid;
        s.in_sof    = vif.in_sof;
        s.in_data   = vif.in_data;
        s.in_index  = vif.in_index;
        s.out_valid = vif.out_valid;
        s.out_sof   = vif.out_sof;
        s.out_data  = vif.out_data;
        s.out_pilot = vif.out_pilot;
        s.out_lock  = vif.out_lock;
        s.out_slip  = vif.out_slip;
        commits_before = trg_model_commits(board.model);
        board.sample(s);
        count_input(s, trg_model_commits(board.model) != commits_before);
        if (!board.failed) count_output(s);
        vif.cycle = board.cycle;
      end
    endtask

    static function int bps_combo(bit [31:0] mode, bit [31:0] bps);
      int format = mode[1:0] == 2'd3 ? 2 : int'(mode[1:0]);
      int blind = mode[3:2] >= 2'd2;
      int window = bps[3:2] == 2'd3 ? 2 : int'(bps[3:2]);
      return ((((format * 2 + int'(bps[0])) * 2 + blind) * 2 + int'(bps[1])) * 3 + window) * 2 +
          int'(bps[4]);
    endfunction

    // reads the model after it took the edge, where a commit carried the shadow set
    function void count_input(const ref edge_t s, input bit commit);
      bit [31:0] shadow_mode = trg_model_read(board.model, ADDR_MODE);
      bit [31:0] shadow_bps = trg_model_read(board.model, ADDR_BPS);
      bit        accepted = s.rst_n && s.in_valid;
      bit        bps_word;

      // resets
      if (!s.rst_n && last_rst_n && streaming) seen.resets_datapath++;
      if (!s.presetn && last_presetn && presetn_released) seen.resets_register++;
      if (s.presetn) presetn_released = 1'b1;
      last_rst_n   = s.rst_n;
      last_presetn = s.presetn;
      if (!s.rst_n) begin
        active_mode = MODE_DEFAULT;
        active_bps = BPS_DEFAULT;
        framed = 1'b0;
        streaming = 1'b0;
        idle = 0;
        last_bps_word = 1'b0;
        return;
      end
      if (!accepted) begin
        if (streaming) idle++;
        return;
      end

      // commits
      if (commit) begin
        seen.commits++;
        if (shadow_mode != active_mode || shadow_bps != active_bps) seen.commits_changed++;
        if (streaming && idle == 0) seen.commits_traffic++;
        active_mode = shadow_mode;
        active_bps  = shadow_bps;
      end

      // word configuration
      framed   = framed || s.in_sof;
      bps_word = framed && active_mode[3:2] != 2'd0;
      if (streaming && idle > 0) begin
        seen.gaps++;
        if (bps_word && last_bps_word && !s.in_sof) seen.gaps_bps++;
      end
      streaming = 1'b1;
      idle = 0;
      last_bps_word = bps_word;
      if (!framed) return;
      seen.words++;
      seen.format[active_mode[1:0]]++;
      seen.est[active_mode[3:2]]++;
      seen.spacing[active_mode[5:4]]++;
      seen.pol_avg[active_mode[6]]++;
      seen.phases[active_bps[0]]++;
      seen.averaging[active_bps[1]]++;
      seen.window[active_bps[3:2]]++;
      seen.joint[active_bps[4]]++;
      if (bps_word) seen.bps[bps_combo(active_mode, active_bps)] = 1'b1;
    endfunction

    // rotation table indices of the word, from the model's fine index; groups
    // are pilot and BPS with 8 and 16 phases, then blind
    function void count_rotation();
      int        est;
      int        phases;
      bit [31:0] used;
      used = trg_model_last_rotation(board.model, est, phases);
      if (est == 0) return;
      seen.rotation[(est >= 2 ? 2 : 0)+(phases == 16 ? 1 : 0)] |= used;
    endfunction

    // output flags, once the scoreboard has matched them with the model
    function void count_output(const ref edge_t s);
      if (!s.rst_n) last_lock = 1'b0;
      if (s.out_valid !== 1'b1) return;
      count_rotation();
      if (s.out_slip[0]) seen.slips_x++;
      if (s.out_slip[1]) seen.slips_y++;
      if (last_lock && !s.out_lock) seen.lock_lost++;
      if (!last_lock && s.out_lock) seen.lock_gained++;
      last_lock = s.out_lock;
    endfunction

    static function string field(string key, longint values[]);
      string text = {" ", key, "="};
      foreach (values[k]) text = {text, k == 0 ? "" : ",", $sformatf("%0d", values[k])};
      return text;
    endfunction

    static function string count(string key, longint value);
      return $sformatf(" %s=%0d", key, value);
    endfunction

    // one line per test, read by scripts/coverage.py
    function void report();
      string line = {"COVER", count("words", seen.words)};
      line = {line, field("format", seen.format), field("est", seen.est)};
      line = {line, field("spacing", seen.spacing), field("pol_avg", seen.pol_avg)};
      line = {line, field("phases", seen.phases), field("averaging", seen.averaging)};
      line = {line, field("window", seen.window), field("joint", seen.joint)};
      line = {line, $sformatf(" bps=%036h", seen.bps)};
      line = {line, count("gaps", seen.gaps), count("gaps_bps", seen.gaps_bps)};
      line = {line, count("commits", seen.commits), count("commits_changed", seen.commits_changed)};
      line = {line, count("commits_traffic", seen.commits_traffic)};
      line = {line, count("resets_datapath", seen.resets_datapath)};
      line = {line, count("resets_register", seen.resets_register)};
      line = {line, count("slips_x", seen.slips_x), count("slips_y", seen.slips_y)};
      line = {line, count("lock_lost", seen.lock_lost), count("lock_gained", seen.lock_gained)};
      line = {line, $sformatf(" rotation=%08h,%08h,%08h,%08h", seen.rotation[0], seen.rotation[1],
                              seen.rotation[2], seen.rotation[3])};
      $display("%s", line);
    endfunction
  endclass

endpackage
