module trg_csr
  import trg_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  presetn,
    // register port, with paddr[1:0] ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [11:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic           [31:0] pwdata,
    input  logic           [ 3:0] pstrb,
    // every access is permitted
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [ 2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    // datapath
           trg_cfg_if.csr         cfg,
           trg_stat_if.csr        stat
);
  localparam int DATA_W = 32;
  localparam int ADDR_W = 12;
  localparam int STRB_W = DATA_W / 8;
  localparam int COUNT_W = 32;
  localparam int INCR_W = 10;

  localparam int CTRL_COMMIT = 0;
  localparam int CTRL_SNAPSHOT = 1;
  localparam int CTRL_CLEAR = 2;

  localparam int STATUS_LOCK = 0;
  localparam int STATUS_COMMIT_PENDING = 1;
  localparam int STATUS_TABLES_READY = 2;
  localparam int STATUS_FRAMED = 3;

  typedef enum int {
    CNT_SLIPS_X,
    CNT_SLIPS_Y,
    CNT_CORR_X,
    CNT_CORR_Y,
    CNT_LOSSES,
    CNT_SUPERFRAMES,
    CNT_NUM
  } counter_e;

  // register images of the mode fields
  // each image reads only the fields of its own register
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [DATA_W-1:0] mode_bits(word_cfg_t c);
    logic [DATA_W-1:0] bits;
    bits       = '0;
    bits[1:0]  = c.fmt;
    bits[3:2]  = c.est;
    bits[5:4]  = c.spacing;
    bits[6]    = c.pol_avg;
    bits[14:8] = c.offset;
    return bits;
  endfunction

  function automatic logic [DATA_W-1:0] bps_bits(word_cfg_t c);
    logic [DATA_W-1:0] bits;
    bits      = '0;
    bits[0]   = c.phases16;
    bits[1]   = c.sliding;
    bits[3:2] = c.window;
    bits[4]   = c.joint;
    return bits;
  endfunction

  function automatic logic [DATA_W-1:0] loop_bits(word_cfg_t c);
    logic [DATA_W-1:0] bits;
    bits       = '0;
    bits[0]    = c.loop_en;
    bits[7:4]  = c.gain_p;
    bits[11:8] = c.gain_i;
    return bits;
  endfunction

  function automatic logic [DATA_W-1:0] lock_bits(word_cfg_t c);
    logic [DATA_W-1:0] bits;
    bits        = '0;
    bits[3:0]   = c.win_log2;
    bits[6:4]   = c.err_shift;
    bits[15:8]  = c.loss_run;
    bits[23:16] = c.lock_run;
    return bits;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [DATA_W-1:0] merge(logic [DATA_W-1:0] old, logic [DATA_W-1:0] wdata,
                                              logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] bits;
    for (int b = 0; b < STRB_W; b++) begin
      bits[8*b+:8] = strb[b] ? wdata[8*b+:8] : old[8*b+:8];
    end
    return bits;
  endfunction

  function automatic logic [COUNT_W-1:0] add_sat(logic [COUNT_W-1:0] count,
                                                 logic [INCR_W-1:0] step);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(step);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  // transfer
  // The register file takes its reset from presetn_q, which drives pready, so
  // a transfer that completes at the first low edge of presetn acts in full and
  // none completes at an edge at which the file resets.
  logic              presetn_q;
  logic [ADDR_W-1:0] addr;
  logic              access;
  logic              write_access;

  always_ff @(posedge clk) begin
    presetn_q <= presetn;
  end

  assign pready = presetn_q;
  assign cfg.regs_live = presetn_q;
  assign addr = {paddr[ADDR_W-1:2], 2'b00};
  assign access = psel && penable && presetn_q;
  assign write_access = access && pwrite;

  // shadow set
  word_cfg_t              shadow;
  logic      [DATA_W-1:0] shadow_taps;
  logic      [DATA_W-1:0] shadow_seed_x;
  logic      [DATA_W-1:0] shadow_seed_y;
  word_cfg_t              shadow_next;
  // no mode register has a field in the top byte
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [DATA_W-1:0] merged;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    shadow_next = shadow;
    merged = '0;
    case (addr)
      ADDR_MODE: begin
        merged = merge(mode_bits(shadow), pwdata, pstrb);
        shadow_next.fmt = fmt_e'(merged[1:0]);
        shadow_next.est = est_e'(merged[3:2]);
        shadow_next.spacing = spacing_e'(merged[5:4]);
        shadow_next.pol_avg = merged[6];
        shadow_next.offset = merged[14:8];
      end
      ADDR_BPS: begin
        merged = merge(bps_bits(shadow), pwdata, pstrb);
        shadow_next.phases16 = merged[0];
        shadow_next.sliding = merged[1];
        shadow_next.window = window_e'(merged[3:2]);
        shadow_next.joint = merged[4];
      end
      ADDR_LOOP: begin
        merged = merge(loop_bits(shadow), pwdata, pstrb);
        shadow_next.loop_en = merged[0];
        shadow_next.gain_p = merged[7:4];
        shadow_next.gain_i = merged[11:8];
      end
      ADDR_LOOP_INIT: begin
        merged = merge(DATA_W'(shadow.loop_init), pwdata, pstrb);
        shadow_next.loop_init = merged[23:0];
      end
      ADDR_LOCK: begin
        merged = merge(lock_bits(shadow), pwdata, pstrb);
        shadow_next.win_log2 = merged[3:0];
        shadow_next.err_shift = merged[6:4];
        shadow_next.loss_run = merged[15:8];
        shadow_next.lock_run = merged[23:16];
      end
      ADDR_SLIP: begin
        merged = merge(DATA_W'(shadow.floor), pwdata, pstrb);
        shadow_next.floor = merged[11:0];
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!presetn_q) begin
      shadow        <= CFG_DEFAULT;
      shadow_seed_x <= SEED_X_DEFAULT;
      shadow_seed_y <= SEED_Y_DEFAULT;
    end else if (write_access) begin
      shadow <= shadow_next;
      case (addr)
        ADDR_SEED_X: shadow_seed_x <= merge(shadow_seed_x, pwdata, pstrb);
        ADDR_SEED_Y: shadow_seed_y <= merge(shadow_seed_y, pwdata, pstrb);
        default: ;
      endcase
    end
  end

  // shadow taps, and their value after the next edge
  // The taps of a write are taken from the bus one edge ahead, in its setup
  // phase, so the jump tables for them are ready one edge after the write.
  // A transfer held over the edge that completes it writes the same value
  // again, so it needs no case of its own.
  logic [DATA_W-1:0] taps_now;
  logic [DATA_W-1:0] taps_next;
  logic              taps_coming;

  always_comb begin
    if (!presetn_q) taps_now = TAPS_DEFAULT;
    else if (write_access && addr == ADDR_LFSR_TAPS) taps_now = merge(shadow_taps, pwdata, pstrb);
    else taps_now = shadow_taps;
  end

  assign taps_coming = psel && pwrite && addr == ADDR_LFSR_TAPS;

  always_ff @(posedge clk) begin
    shadow_taps <= taps_now;
    if (!presetn) taps_next <= TAPS_DEFAULT;
    else if (taps_coming) taps_next <= merge(taps_now, pwdata, pstrb);
    else taps_next <= taps_now;
  end

  // commands
  logic ctrl_write;
  logic commit_write;
  logic snapshot;
  logic clear;

  assign ctrl_write = write_access && (addr == ADDR_CTRL) && pstrb[0];
  assign commit_write = ctrl_write && pwdata[CTRL_COMMIT];
  assign snapshot = ctrl_write && pwdata[CTRL_SNAPSHOT];
  assign clear = ctrl_write && pwdata[CTRL_CLEAR];

  assign cfg.shadow = shadow;
  assign cfg.shadow_seed_x = shadow_seed_x;
  assign cfg.shadow_seed_y = shadow_seed_y;
  assign cfg.taps_next = taps_next;

  // commit
  // trg_ingress commits the word in its input register from the same registers,
  // and the active set follows at the next edge
  logic tables_ready;
  logic commit_request;
  logic commit_take;

  assign tables_ready = cfg.tables_ready;
  assign commit_take  = cfg.sof_s1 && commit_request && tables_ready && rst_n;
  assign cfg.request  = commit_request;

  always_ff @(posedge clk) begin
    if (!presetn_q) begin
      commit_request <= 1'b0;
    end else if (commit_write) begin
      commit_request <= 1'b1;
    end else if (commit_take) begin
      commit_request <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.cfg    <= CFG_DEFAULT;
      cfg.seed_x <= SEED_X_DEFAULT;
      cfg.seed_y <= SEED_Y_DEFAULT;
    end else if (commit_take) begin
      cfg.cfg    <= shadow;
      cfg.seed_x <= shadow_seed_x;
      cfg.seed_y <= shadow_seed_y;
    end
  end

  // lock state machine
  logic              locked;
  logic              lock_loss;
  logic              slip_locked;
  logic [DATA_W-1:0] pilot_power;
  logic [DATA_W-1:0] error_power;

  trg_csr_lock u_lock (
      .clk          (clk),
      .rst_n        (rst_n),
      .presetn_q    (presetn_q),
      .pow_valid    (stat.pow_valid),
      .pow_restart  (stat.pow_restart),
      .pow_win_log2 (stat.pow_cfg.win_log2),
      .pow_err_shift(stat.pow_cfg.err_shift),
      .pow_loss_run (stat.pow_cfg.loss_run),
      .pow_lock_run (stat.pow_cfg.lock_run),
      .pow_seq      (stat.pow_seq),
      .pow_npilot   (stat.pow_npilot),
      .pilot_pow    (stat.pilot_pow),
      .error_pow    (stat.error_pow),
      .flag_seq     (stat.flag_seq),
      .lock_flag    (stat.lock_flag),
      .slip_seq     (stat.slip_seq),
      .slip_locked  (slip_locked),
      .locked       (locked),
      .lock_loss    (lock_loss),
      .reinit_valid (cfg.reinit_valid),
      .reinit_seq   (cfg.reinit_seq),
      .pilot_power  (pilot_power),
      .error_power  (error_power)
  );

  // slip records of locked words wait for the power record of their word
  localparam int SLIP_DEPTH = 8;
  localparam int SLIP_PTR_W = $clog2(SLIP_DEPTH) + 1;
  localparam int SLIP_COUNT_W = 4;
  localparam int CORR_COUNT_W = 10;

  typedef struct packed {
    logic [1:0][SLIP_COUNT_W-1:0] slips;
    logic [1:0][CORR_COUNT_W-1:0] corrected;
  } slip_entry_t;

  slip_entry_t                  slip_fifo   [SLIP_DEPTH];
  logic        [SLIP_PTR_W-1:0] slip_write;
  logic        [SLIP_PTR_W-1:0] slip_read;
  slip_entry_t                  slip_record;
  slip_entry_t                  slip_head;
  slip_entry_t                  slip_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slip_write <= '0;
      slip_read  <= '0;
    end else begin
      if (stat.slip_valid) begin
        slip_write <= slip_write + 1'b1;
      end
      if (stat.pow_valid) begin
        slip_read <= slip_read + 1'b1;
      end
    end
  end

  always_comb begin
    slip_record = '0;
    if (slip_locked) begin
      slip_record.slips = stat.slip_count;
      slip_record.corrected = stat.corr_count;
    end
  end

  always_ff @(posedge clk) begin
    if (stat.slip_valid) begin
      slip_fifo[slip_write[SLIP_PTR_W-2:0]] <= slip_record;
    end
  end

  assign slip_head = slip_fifo[slip_read[SLIP_PTR_W-2:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slip_word <= '0;
    end else begin
      slip_word <= stat.pow_valid ? slip_head : '0;
    end
  end

  // counters
  logic [CNT_NUM-1:0][ INCR_W-1:0] incr;
  logic [CNT_NUM-1:0][COUNT_W-1:0] live;
  logic [CNT_NUM-1:0][COUNT_W-1:0] live_next;
  logic [CNT_NUM-1:0][COUNT_W-1:0] held;

  // A lock loss arrives late in the cycle, so its counter adds one ahead of the event and
  // selects the sum after it. A datapath reset wins over the word effects due at its own
  // edge, as it does for the lock state and the power registers.
  always_comb begin
    incr = '0;
    incr[CNT_SLIPS_X] = INCR_W'(slip_word.slips[0]);
    incr[CNT_SLIPS_Y] = INCR_W'(slip_word.slips[1]);
    incr[CNT_CORR_X] = INCR_W'(slip_word.corrected[0]);
    incr[CNT_CORR_Y] = INCR_W'(slip_word.corrected[1]);
    incr[CNT_LOSSES] = INCR_W'(1);
    incr[CNT_SUPERFRAMES] = INCR_W'(1);
    for (int c = 0; c < CNT_NUM; c++) begin
      live_next[c] = add_sat(live[c], incr[c]);
    end
    if (!rst_n) begin
      live_next[CNT_CORR_Y:CNT_SLIPS_X] = live[CNT_CORR_Y:CNT_SLIPS_X];
    end
    if (!lock_loss || !rst_n) begin
      live_next[CNT_LOSSES] = live[CNT_LOSSES];
    end
    if (!cfg.sof_s1) begin
      live_next[CNT_SUPERFRAMES] = live[CNT_SUPERFRAMES];
    end
  end

  always_ff @(posedge clk) begin
    if (!presetn_q) begin
      live <= '0;
      held <= '0;
    end else begin
      if (snapshot) begin
        held <= live;
      end
      live <= clear ? '0 : live_next;
    end
  end

  // read mux
  logic [DATA_W-1:0] rdata;
  logic              mapped;
  logic              read_only;

  always_comb begin
    rdata = '0;
    mapped = 1'b1;
    read_only = 1'b0;
    case (addr)
      ADDR_ID: begin
        rdata = ID_VALUE;
        read_only = 1'b1;
      end
      ADDR_CTRL: rdata[CTRL_COMMIT] = commit_request;
      ADDR_STATUS: begin
        rdata[STATUS_LOCK] = locked;
        rdata[STATUS_COMMIT_PENDING] = commit_request;
        rdata[STATUS_TABLES_READY] = tables_ready;
        rdata[STATUS_FRAMED] = stat.framed;
        read_only = 1'b1;
      end
      ADDR_FREQ: begin
        rdata = {{(DATA_W - NCO_W) {stat.freq[NCO_W-1]}}, stat.freq};
        read_only = 1'b1;
      end
      ADDR_MODE: rdata = mode_bits(shadow);
      ADDR_BPS: rdata = bps_bits(shadow);
      ADDR_LFSR_TAPS: rdata = shadow_taps;
      ADDR_SEED_X: rdata = shadow_seed_x;
      ADDR_SEED_Y: rdata = shadow_seed_y;
      ADDR_LOOP: rdata = loop_bits(shadow);
      ADDR_LOOP_INIT: rdata[23:0] = shadow.loop_init;
      ADDR_LOCK: rdata = lock_bits(shadow);
      ADDR_SLIP: rdata[11:0] = shadow.floor;
      ADDR_SLIPS_X: begin
        rdata = held[CNT_SLIPS_X];
        read_only = 1'b1;
      end
      ADDR_SLIPS_Y: begin
        rdata = held[CNT_SLIPS_Y];
        read_only = 1'b1;
      end
      ADDR_CORR_X: begin
        rdata = held[CNT_CORR_X];
        read_only = 1'b1;
      end
      ADDR_CORR_Y: begin
        rdata = held[CNT_CORR_Y];
        read_only = 1'b1;
      end
      ADDR_LOSSES: begin
        rdata = held[CNT_LOSSES];
        read_only = 1'b1;
      end
      ADDR_SUPERFRAMES: begin
        rdata = held[CNT_SUPERFRAMES];
        read_only = 1'b1;
      end
      ADDR_PILOT_POWER: begin
        rdata = pilot_power;
        read_only = 1'b1;
      end
      ADDR_ERROR_POWER: begin
        rdata = error_power;
        read_only = 1'b1;
      end
      default: mapped = 1'b0;
    endcase
  end

  assign prdata  = (psel && !pwrite) ? rdata : '0;
  assign pslverr = access && (!mapped || (pwrite && read_only));
endmodule
