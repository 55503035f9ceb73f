package trg_dpi_pkg;

  localparam int MAX_LANES = 256;
  localparam int DATA_BITS = 2 * MAX_LANES * 16;

  typedef bit [DATA_BITS-1:0] data_t;
  typedef bit [MAX_LANES-1:0] pilot_t;

  // bit-true model
  import "DPI-C" function chandle trg_model_new(int lanes);
  import "DPI-C" function void trg_model_free(chandle model);
  import "DPI-C" function void trg_model_edge(
    chandle model, int rst_n, int presetn, int in_valid, int in_sof, input data_t in_data,
    int apb_write, int apb_addr, int unsigned apb_wdata, int apb_strb);
  import "DPI-C" function int trg_model_pop(
    chandle model, output data_t out_data, output pilot_t out_pilot, output int out_sof,
    output int out_lock, output int out_slip);
  import "DPI-C" function int unsigned trg_model_read(chandle model, int addr);
  import "DPI-C" function chandle trg_model_copy(chandle model);
  import "DPI-C" function int unsigned trg_model_commits(chandle model);
  import "DPI-C" function int unsigned trg_model_last_rotation(
    chandle model, output int est_mode, output int phases);

  // channel
  import "DPI-C" function chandle trg_channel_new(int lanes, int seed);
  import "DPI-C" function void trg_channel_free(chandle channel);
  import "DPI-C" function void trg_channel_set_frame(
    chandle channel, int framed, int format, int spacing, int offset, int unsigned taps,
    int unsigned seed_x, int unsigned seed_y, int sf_words);
  import "DPI-C" function void trg_channel_set_noise(chandle channel, real snr_db);
  import "DPI-C" function void trg_channel_set_signal(chandle channel, real gain);
  import "DPI-C" function void trg_channel_set_phase(
    chandle channel, real linewidth_hz, real offset_hz, real phase0_rad);
  import "DPI-C" function void trg_channel_set_dispersion(chandle channel, real cd_ps_nm);
  import "DPI-C" function void trg_channel_set_point(chandle channel, int point, int skip_words);
  import "DPI-C" function int trg_channel_peek_sof(chandle channel);
  import "DPI-C" function int trg_channel_next(
    chandle channel, output data_t data, output int sof, output pilot_t pilot);
  import "DPI-C" function int trg_channel_receive(chandle channel, int index, input data_t data);
  import "DPI-C" function real trg_channel_bits(chandle channel, int point);
  import "DPI-C" function real trg_channel_errors(chandle channel, int point);
  import "DPI-C" function real trg_channel_slips(chandle channel, int point);
  import "DPI-C" function real trg_channel_snr(chandle channel, int point);
  import "DPI-C" function real trg_ber_theory(int format, real snr_db);
  import "DPI-C" function real trg_snr_for_ber(int format, real ber);
  import "DPI-C" function real trg_channel_required_snr(chandle channel, int points, real ber);

  // stimulus randomness
  import "DPI-C" function chandle trg_rng_new(int seed);
  import "DPI-C" function int trg_rng_below(chandle rng, int limit);
  import "DPI-C" function int unsigned trg_rng_u32(chandle rng);

endpackage
