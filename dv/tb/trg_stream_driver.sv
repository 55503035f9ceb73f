package trg_stream_pkg;
  import trg_dpi_pkg::*;
  import trg_scoreboard_pkg::*;

  typedef enum int {
    GAP_NONE,
    GAP_RANDOM,
    GAP_PERIODIC,
    GAP_LONG
  } gap_kind_t;

  // idle clocks carry random data and flags, which the block must ignore
  class trg_stream_driver;
    virtual trg_tb_if vif;
    chandle    channel;
    chandle    rng;

    bit        running;
    gap_kind_t gap_kind = GAP_NONE;
    int        gap_percent = 10;
    int        gap_period = 4;
    int        gap_length = 1;
    int        long_gap_max = 40;
    longint    hold_sof_until;
    bit        hold_sof;
    longint    words;
    int        since_gap;
    int        gap_left;

    trg_scoreboard board;

    data_t     junk;

    function new(virtual trg_tb_if vif, chandle channel, chandle rng, trg_scoreboard board);
      this.vif     = vif;
      this.board   = board;
      this.channel = channel;
      this.rng     = rng;
      for (int k = 0; k < DATA_BITS / 32; k++) junk[k*32+:32] = trg_rng_u32(rng);
    endfunction

    function void random_gaps(int percent);
      gap_kind    = GAP_RANDOM;
      gap_percent = percent;
    endfunction

    function void periodic_gaps(int period, int length);
      gap_kind   = GAP_PERIODIC;
      gap_period = period;
      gap_length = length;
    endfunction

    function void long_gaps(int percent, int longest);
      gap_kind     = GAP_LONG;
      gap_percent  = percent;
      long_gap_max = longest;
    endfunction

    function bit want_word();
      if (!running) return 1'b0;
      if (gap_left > 0) begin
        gap_left--;
        return 1'b0;
      end
      case (gap_kind)
        GAP_RANDOM: if (trg_rng_below(rng, 100) < gap_percent) return 1'b0;
        GAP_PERIODIC:
        if (since_gap >= gap_period) begin
          since_gap = 0;
          gap_left  = gap_length - 1;
          return 1'b0;
        end
        GAP_LONG:
        if (trg_rng_below(rng, 100) < gap_percent) begin
          gap_left = trg_rng_below(rng, long_gap_max);
          return 1'b0;
        end
        default: ;
      endcase
      return 1'b1;
    endfunction

    task run();
      data_t  data;
      pilot_t pilot;
      int     sof;
      int     index;
      forever begin
        @(posedge vif.clk);
        if (want_word() && !(trg_channel_peek_sof(channel) != 0 &&
                             (hold_sof || vif.cycle < hold_sof_until))) begin
          index = trg_channel_next(channel, data, sof, pilot);
          vif.in_valid <= 1'b1;
          vif.in_sof   <= sof[0];
          vif.in_data  <= data;
          vif.in_index <= index;
          if (board.check_pilots) begin
            board.sent_data[index]  = data;
            board.sent_pilot[index] = pilot;
          end
          words++;
          since_gap++;
        end else begin
          junk[trg_rng_below(rng, DATA_BITS)] ^= 1'b1;
          vif.in_valid <= 1'b0;
          vif.in_sof   <= trg_rng_below(rng, 2) != 0;
          vif.in_data  <= junk;
          vif.in_index <= -1;
        end
      end
    endtask
  endclass

endpackage
