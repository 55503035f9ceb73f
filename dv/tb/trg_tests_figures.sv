package trg_tests_figures_pkg;
  import trg_dpi_pkg::*;
  import trg_tests_pkg::*;
  import trg_tests_modes_pkg::*;
  import trg_tests_perf_pkg::*;

  localparam real TARGET_BER = 1e-2;
  localparam real COST_LIMIT = 0.3;
  localparam real LOSS_LIMIT = 0.15;

  class trg_figure_test extends trg_perf_test;
    real snr_points[$];

    function new(virtual trg_tb_if vif, int lanes, int latency, string name, int seed);
      super.new(vif, lanes, latency, name, seed);
    endfunction

    function real log_ber(chandle source, int point);
      return $log10(trg_channel_errors(source, point) / trg_channel_bits(source, point));
    endfunction

    // least-squares line of log BER over the points, and the scatter of the
    // points about it in decades
    function void fit(chandle source, output real slope, output real scatter);
      real mean_snr = 0.0;
      real mean_level = 0.0;
      real sxx = 0.0;
      real sxy = 0.0;
      real residuals = 0.0;
      int  count = snr_points.size();
      foreach (snr_points[k]) begin
        mean_snr += snr_points[k] / count;
        mean_level += log_ber(source, k) / count;
      end
      foreach (snr_points[k]) begin
        sxx += (snr_points[k] - mean_snr) ** 2;
        sxy += (snr_points[k] - mean_snr) * (log_ber(source, k) - mean_level);
      end
      slope = sxy / sxx;
      foreach (snr_points[k])
        residuals += (log_ber(source, k) - mean_level - slope * (snr_points[k] - mean_snr)) ** 2;
      scatter = count > 2 ? $sqrt(residuals / (count - 2)) : 0.0;
    endfunction

    // Required SNR between the nearest points that bracket the target BER,
    // interpolated in log BER as the channel model does, and its standard
    // deviation. The log BER of a point with E errors is given a deviation of
    // sqrt(2 / E) / ln 10, because the bit errors of one symbol are not
    // independent, or the scatter of the points about their line where that
    // is larger, as it is when phase noise makes the errors come in bursts.
    function void required_snr(chandle source, output real value, output real sigma);
      real target = $log10(TARGET_BER);
      real slope;
      real scatter;
      fit(source, slope, scatter);
      value = -1.0;
      sigma = 0.0;
      foreach (snr_points[a])
        foreach (snr_points[b]) begin
          real errors_a = trg_channel_errors(source, a);
          real errors_b = trg_channel_errors(source, b);
          real level_a;
          real level_b;
          real deviation_a;
          real deviation_b;
          real step = snr_points[b] - snr_points[a];
          bit  inner = 1'b1;
          if (step <= 0.0 || errors_a <= 0.0 || errors_b <= 0.0) continue;
          level_a = log_ber(source, a);
          level_b = log_ber(source, b);
          if (level_a < target || level_b > target || level_a == level_b) continue;
          foreach (snr_points[k]) if (snr_points[k] > snr_points[a] && snr_points[k] < snr_points[b]) inner = 1'b0;
          if (!inner) continue;
          deviation_a = $sqrt(2.0 / errors_a) / $ln(10.0);
          deviation_b = $sqrt(2.0 / errors_b) / $ln(10.0);
          if (deviation_a < scatter) deviation_a = scatter;
          if (deviation_b < scatter) deviation_b = scatter;
          value = snr_points[a] + (level_a - target) / (level_a - level_b) * step;
          sigma = step / ((level_a - level_b) * (level_a - level_b)) *
                  $sqrt(((target - level_b) * deviation_a) ** 2 + ((level_a - target) * deviation_b) ** 2);
        end
    endfunction

    // The block and the double model see the same noise, so their difference
    // is far steadier than either curve. Its deviation is taken from the
    // spread of the per-point differences in log BER, over the slope of the
    // double model's curve.
    function real loss_sigma();
      real slope;
      real scatter;
      real mean = 0.0;
      real spread = 0.0;
      int  count = snr_points.size();
      fit(twin, slope, scatter);
      foreach (snr_points[k]) mean += (log_ber(channel, k) - log_ber(twin, k)) / count;
      foreach (snr_points[k]) spread += (log_ber(channel, k) - log_ber(twin, k) - mean) ** 2;
      if (count < 2 || slope == 0.0) return 1.0;
      return $sqrt(spread / (count - 1)) / (slope < 0.0 ? -slope : slope);
    endfunction

    // Checks a figure against its limit plus MARGIN standard deviations. The
    // allowance may not exceed MAX_MARGIN, so a run too short to resolve the
    // figure fails instead of passing on a wide margin. A point without
    // errors makes the deviation undefined, which fails the same way.
    function void check_figure(string what, real figure, real sigma, real limit, real margin, real largest);
      real allowance = margin * sigma;
      $display("TABLE rsnr-margin %s %0.3f dB sigma %0.3f dB limit %0.3f dB allowance %0.3f dB", what, figure,
               sigma, limit, allowance);
      if (!(allowance <= largest))
        fail($sformatf("%s: %0.1f sigma is %0.3f dB, more than the %0.3f dB allowed; the run is too short",
                       what, margin, allowance, largest));
      else if (figure > limit + allowance)
        fail($sformatf("%s %0.3f dB above %0.3f dB plus %0.3f dB", what, figure, limit, allowance));
      else if (figure < -limit - allowance)
        fail($sformatf("%s %0.3f dB below -%0.3f dB minus %0.3f dB", what, figure, limit, allowance));
    endfunction

    // RSNR cost against theory and, with +DOUBLE, quantization loss against
    // the double model, each with a statistical allowance
    task test_rsnr_check();
      real low = 13.75;
      real step = 0.25;
      int count = 4;
      real linewidth = 100e3;
      real dispersion = 0.0;
      real margin = 3.0;
      real largest = 0.1;
      real theory;
      real value;
      real sigma;
      real double_value;
      real double_sigma;
      choose_mode(EST_BPS);
      void'($value$plusargs("MARGIN=%f", margin));
      void'($value$plusargs("MAX_MARGIN=%f", largest));
      rsnr_sweep(low, step, count, linewidth, dispersion);
      for (int k = 0; k < count; k++) snr_points.push_back(low + k * step);

      theory = trg_snr_for_ber(format, TARGET_BER);
      required_snr(channel, value, sigma);
      if (twin != null) required_snr(twin, double_value, double_sigma);
      show_rsnr(low, step, count, linewidth, dispersion, value, theory, double_value);
      if (value < 0.0) fail("the points do not bracket BER 1e-2 for the block");
      else if (twin != null && double_value < 0.0) fail("the points do not bracket BER 1e-2 for the double model");
      else begin
        if ($test$plusargs("COST")) check_figure("RSNR cost", value - theory, sigma, COST_LIMIT, margin, largest);
        if (twin != null) check_figure("quantization loss", value - double_value, loss_sigma(), LOSS_LIMIT, margin, largest);
      end
    endtask

    virtual task run_extra(output bit known);
      if (name != "rsnr_check") begin
        super.run_extra(known);
        return;
      end
      known = 1'b1;
      fork
        watch_ports();
      join_none
      budget = 64 * longint'(scale) + 400000;
      test_rsnr_check();
    endtask
  endclass

endpackage
