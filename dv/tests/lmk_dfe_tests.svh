// Front-end tests of the pulse blanker and the notch sections at the top level. The rings of
// every front end are captured at the unit's ports and compared with the reference model fed the
// samples and configuration that the unit took.
class lmk_dfe_bench;

  lmk_env      env;
  string       name;
  int unsigned failures;
  bit [31:0]   gps_fcw;
  bit [31:0]   glo_fcw;
  int unsigned gps_shift[NUM_ANT] = '{11, 11, 11, 11};
  int unsigned glo_shift[NUM_ANT] = '{11, 11, 11, 11};
  int          gps_sats[$];      // generator index of each GPS satellite
  int          glo_sats[$];
  longint unsigned start_cycle;  // cycle of the first strobe

  localparam real INPUT_RATE = 40.0e6;

  // Words of notch section s at 0x10 + 0x10 s in the antenna's block
  localparam bit [15:0] SECTION_CTRL = 16'h0;
  localparam bit [15:0] SECTION_FREQ = 16'h4;
  localparam bit [15:0] SECTION_TRACK = 16'h8;
  localparam bit [15:0] SECTION_POWER = 16'hC;
  localparam bit [31:0] NOTCH_CTRL_RESET = 32'h0503_1060;

  function new(lmk_env env, string name);
    this.env = env;
    this.name = name;
    gps_fcw = 32'(longint'($floor(-14.58e6 / INPUT_RATE * 4294967296.0 + 0.5)));
    glo_fcw = 32'(longint'($floor(12.0e6 / INPUT_RATE * 4294967296.0 + 0.5)));
  endfunction

  string       failed[$];

  // Failures are reported at the end, so that every figure of the run is printed first
  function void fail(string text);
    failures++;
    failed.push_back(text);
    $display("%s: check failed: %s", name, text);
  endfunction

  function void finish();
    foreach (failed[k]) lmk_fail($sformatf("%s: %s", name, failed[k]));
    if (failures == 0) $display("%s: all checks passed", name);
  endfunction

  // ADDRESSES
  static function bit [15:0] dfe_reg(int a, bit [15:0] offset);
    return R_DFE_BASE + 16'(a) * R_DFE_STRIDE + offset;
  endfunction

  static function bit [15:0] blank_reg(int a, bit [15:0] offset);
    return lmk_reg_pkg::NOTCH_BASE + 16'(a) * lmk_reg_pkg::NOTCH_STRIDE + offset;
  endfunction

  static function bit [15:0] notch_reg(int a, int s, bit [15:0] offset);
    return lmk_reg_pkg::NOTCH_BASE + 16'(a) * lmk_reg_pkg::NOTCH_STRIDE + 16'h10 + 16'(s) * 16'h10 + offset;
  endfunction

  static function bit [31:0] notch_ctrl(int unsigned mode, int unsigned radius, int unsigned step,
                                        int unsigned engage, int unsigned release_shift);
    return (32'(mode) << 0) | (32'(radius) << 4)
           | (32'(step) << 8) | (32'(engage) << 16)
           | (32'(release_shift) << 24);
  endfunction

  static function bit [31:0] blank_ctrl(bit enable, int unsigned threshold, int unsigned pre, int unsigned post);
    return (32'(enable) << lmk_reg_pkg::BLANK_CTRL_ENABLE_LSB)
           | (32'(threshold) << lmk_reg_pkg::BLANK_CTRL_THRESHOLD_LSB)
           | (32'(pre) << lmk_reg_pkg::BLANK_CTRL_PRE_LSB) | (32'(post) << lmk_reg_pkg::BLANK_CTRL_POST_LSB);
  endfunction

  static function real word_hz(bit [31:0] word);
    return real'($signed(word)) / 4294967296.0 * INPUT_RATE;
  endfunction

  static function bit [31:0] hz_word(real hz);
    return 32'(longint'($floor(hz / INPUT_RATE * 4294967296.0 + 0.5)));
  endfunction

  // SET-UP
  // Strobes are held off until the front ends are configured. Each antenna starts from the given
  // gain word, and the AGC then runs with a window of 256 strobes toward the share of top-bin
  // counts given in percent.
  task setup(int unsigned gain[NUM_ANT], real top_share[NUM_ANT], bit do_reset = 1'b1);
    lmk_dfe_probe_pkg::lmk_dfe_log::enabled = 1'b1;
    env.fe.period = 32'hFFFF_FFFF;
    if (do_reset) env.reset(10);
    env.wait_init();
    for (int a = 0; a < NUM_ANT; a++) begin
      int unsigned target = int'(512.0 * top_share[a] / 100.0 + 0.5);
      env.host.write(dfe_reg(a, lmk_reg_pkg::ADDR_DFE_DC_CTRL), 32'h0);
      env.host.write(dfe_reg(a, lmk_reg_pkg::ADDR_DFE_GPS_FCW), gps_fcw);
      env.host.write(dfe_reg(a, lmk_reg_pkg::ADDR_DFE_GLO_FCW), glo_fcw);
      write_shift(a);
      env.host.write(dfe_reg(a, lmk_reg_pkg::ADDR_DFE_AGC_CTRL), {12'h0, 4'h0, 2'b0, 6'(gain[a]), 8'h1});
      env.host.write(dfe_reg(a, lmk_reg_pkg::ADDR_DFE_AGC_TARGET), target);
      env.host.write(dfe_reg(a, lmk_reg_pkg::ADDR_DFE_AGC_DEADBAND), (target + 7) / 8);
      env.host.write(dfe_reg(a, lmk_reg_pkg::ADDR_DFE_AGC_CTRL), {12'h0, 4'h0, 2'b0, 6'(gain[a]), 8'h0});
    end
  endtask

  task write_shift(int a);
    env.host.write(dfe_reg(a, lmk_reg_pkg::ADDR_DFE_REQ_SHIFT), {24'h0, 4'(glo_shift[a]), 4'(gps_shift[a])});
  endtask

  task start();
    env.host.write(R_FE_CTRL, 32'h0000_000F);
    env.wait_cycles(4);
    env.fe.period = 2;
    start_cycle = env.cycle();
  endtask

  task wait_ms(real ms);
    env.wait_cycles(int'(ms * 80_000.0));
  endtask

  // SATELLITES
  // Every antenna sees each satellite alike: on the roll axis, no delay between antennas, no data.
  // The generator's antenna gain there is one half, so cn0 is raised by 6 dB to reach the antenna.
  function void add_sats(int unsigned count, real cn0);
    int channels[12] = '{-7, -5, -3, -1, 0, 1, 2, 3, 4, 5, 6, -6};
    env.gen.radius = 0.0;
    for (int k = 0; k < count; k++) begin
      lmk_sat gps = new();
      lmk_sat glo = new();
      gps.prn = k + 1;
      gps.code_chips = 37.25 + 83.5 * k;
      gps.doppler = -2300.0 + 410.0 * k;
      gps.carr_cycles = 0.13 * k;
      gps.cn0 = cn0 + 20.0 * $log10(2.0);
      gps.off_axis = 0.0;
      gps.data_on = 1'b0;
      glo.glonass = 1'b1;
      glo.channel = channels[k];
      glo.code_chips = 11.5 + 41.25 * k;
      glo.doppler = 1700.0 - 330.0 * k;
      glo.carr_cycles = 0.29 * k;
      glo.cn0 = cn0 + 20.0 * $log10(2.0);
      glo.off_axis = 0.0;
      glo.data_on = 1'b0;
      gps_sats.push_back(env.gen.sats.size());
      env.gen.add(gps);
      glo_sats.push_back(env.gen.sats.size());
      env.gen.add(glo);
    end
  endfunction

  // MODEL
  static function lmk_model_notch_cfg_t notch_of(lmk_cfg_pkg::notch_cfg_t c);
    lmk_model_notch_cfg_t m;
    m.mode = c.mode;
    m.radius = c.radius;
    m.step = c.step;
    m.engage_shift = c.engage_shift;
    m.release_shift = c.release_shift;
    m.freq = c.freq;
    return m;
  endfunction

  static function lmk_model_dfe_cfg_t cfg_of(longint unsigned cycle, lmk_cfg_pkg::dfe_cfg_t c, bit features);
    lmk_model_dfe_cfg_t m;
    m.cycle = cycle;
    m.dc_shift = c.dc_shift;
    m.gps_fcw = c.gps_fcw;
    m.glo_fcw = c.glo_fcw;
    m.gps_shift = c.gps_shift;
    m.glo_shift = c.glo_shift;
    m.blank_enable = features && c.blank_enable;
    m.threshold = c.blank_threshold;
    m.pre = c.blank_pre;
    m.post = c.blank_post;
    m.blank_window = c.blank_window;
    for (int s = 0; s < 2; s++) begin
      m.notch[s] = notch_of(c.notch[s]);
      if (!features) m.notch[s].mode = 0;
    end
    return m;
  endfunction

  // The model fed what antenna a took since its last reset. Without features the blanker and
  // both sections are held off, and the release path ignores the log for its constant fields.
  static function lmk_model_dfe run_model(int a, bit features = 1'b1, bit release_path = 1'b0,
                                          bit keep_raw = 1'b0);
    lmk_model_dfe model = new(release_path);
    int unsigned count = lmk_dfe_probe_pkg::lmk_dfe_log::raw[a].size();
    model.keep_raw = keep_raw;
    for (int e = 0; e < lmk_dfe_probe_pkg::lmk_dfe_log::cfgs[a].size(); e++)
      model.cfg_log.push_back(cfg_of(lmk_dfe_probe_pkg::lmk_dfe_log::cfgs[a][e].cycle,
                                     lmk_dfe_probe_pkg::lmk_dfe_log::cfgs[a][e].cfg, features));
    if (model.cfg_log.size() > 0) begin
      lmk_model_dfe_cfg_t last = model.cfg_log[$];
      model.dc_shift = last.dc_shift;
      model.gps_fcw = last.gps_fcw;
      model.glo_fcw = last.glo_fcw;
      model.gps_shift = last.gps_shift;
      model.glo_shift = last.glo_shift;
    end
    for (int k = 0; k < count; k++) begin
      bit [7:0] s = lmk_dfe_probe_pkg::lmk_dfe_log::raw[a][k];
      model.push(s[7:4], s[3:0], lmk_dfe_probe_pkg::lmk_dfe_log::strobe_cycle[a][k]);
    end
    return model;
  endfunction

  // Every captured ring sample of antenna a against the model, from band sample first on.
  // Returns the number of mismatches.
  function int compare_rings(int a, lmk_model_dfe model, string what, longint gps_first = 0,
                             longint glo_first = 0, bit report = 1'b1);
    int bad = 0;
    int compared = 0;
    for (int b = 0; b < 2; b++) begin
      band_e band = (b == 0) ? BAND_GPS : BAND_GLO;
      longint first = (b == 0) ? gps_first : glo_first;
      longint blocks[$];
      longint key;
      if (lmk_dfe_probe_pkg::lmk_dfe_log::seen[a][b].first(key))
        do blocks.push_back(key); while (lmk_dfe_probe_pkg::lmk_dfe_log::seen[a][b].next(key));
      foreach (blocks[index]) begin
        longint block = blocks[index];
        for (int k = 0; k < BLOCK_LEN; k++) begin
          longint n = block * BLOCK_LEN + k;
          iq_t got;
          iq_t want;
          if (!lmk_dfe_probe_pkg::lmk_dfe_log::seen[a][b][block][k] || n < first) continue;
          if (n >= longint'(model.count(band))) continue;
          got = lmk_dfe_probe_pkg::lmk_dfe_log::ring[a][b][block][k];
          want = model.sample(band, n);
          compared++;
          if (got != want) begin
            bad++;
            if (report && bad <= 8)
              fail($sformatf("%s antenna %0d %s band sample %0d: ring (%0d, %0d), model (%0d, %0d)", what, a,
                             b == 0 ? "GPS" : "GLONASS", n, got.i, got.q, want.i, want.q));
          end
        end
      end
    end
    if (compared == 0) fail($sformatf("%s antenna %0d: no ring sample captured", what, a));
    $display("%s: %s antenna %0d, %0d ring samples compared, %0d differ", name, what, a, compared, bad);
    if (lmk_dfe_probe_pkg::lmk_dfe_log::bus_mismatch[a] != 0)
      fail($sformatf("antenna %0d: a replayed ring sample changed %0d times", a,
                     lmk_dfe_probe_pkg::lmk_dfe_log::bus_mismatch[a]));
    return bad;
  endfunction

  // Done pulses of antenna a: block b of GLONASS completes with input sample 128b + 139 and GPS
  // block b with 256b + 267, and the pulse follows that strobe by 26 cycles.
  function void check_done(int a);
    int checked = 0;
    for (int b = 0; b < 2; b++) begin
      for (int d = 0; d < lmk_dfe_probe_pkg::lmk_dfe_log::done_cycle[a][b].size(); d++) begin
        longint block = lmk_dfe_probe_pkg::lmk_dfe_log::done_block[a][b][d];
        longint sample = (b == 0) ? 256 * block + lmk_model_dfe::GPS_DONE_OFFSET
                                  : 128 * block + lmk_model_dfe::GLO_DONE_OFFSET;
        longint delay;
        if (block != d) fail($sformatf("antenna %0d band %0d: done %0d shows block %0d", a, b, d, block));
        if (sample >= lmk_dfe_probe_pkg::lmk_dfe_log::strobe_cycle[a].size()) continue;
        delay = longint'(lmk_dfe_probe_pkg::lmk_dfe_log::done_cycle[a][b][d])
                - longint'(lmk_dfe_probe_pkg::lmk_dfe_log::strobe_cycle[a][sample]);
        checked++;
        if (delay != lmk_model_dfe::DONE_DELAY)
          fail($sformatf("antenna %0d %s block %0d: done %0d cycles after the strobe of sample %0d, expected %0d",
                         a, b == 0 ? "GPS" : "GLONASS", block, delay, sample, lmk_model_dfe::DONE_DELAY));
      end
    end
    if (checked == 0) fail($sformatf("antenna %0d: no done pulse checked", a));
  endfunction

  // BAND SAMPLES AS NUMBERS
  // Ring samples of antenna a from the capture, or from a model, for band samples first to last
  function void ring_values(int a, int b, longint first, longint last, output real re[$], output real im[$]);
    re.delete();
    im.delete();
    for (longint n = first; n <= last; n++) begin
      longint block = n / BLOCK_LEN;
      int k = int'(n % BLOCK_LEN);
      iq_t s = '0;
      if (lmk_dfe_probe_pkg::lmk_dfe_log::seen[a][b].exists(block)
          && lmk_dfe_probe_pkg::lmk_dfe_log::seen[a][b][block][k])
        s = lmk_dfe_probe_pkg::lmk_dfe_log::ring[a][b][block][k];
      re.push_back(real'(s.i));
      im.push_back(real'(s.q));
    end
  endfunction

  static function void model_values(lmk_model_dfe model, int b, longint first, longint last, bit raw,
                                    output real re[$], output real im[$]);
    re.delete();
    im.delete();
    for (longint n = first; n <= last; n++) begin
      if (raw) begin
        int unsigned shift = (b == 0) ? model.gps_shift : model.glo_shift;
        real scale = 2.0 ** (shift + 4);
        re.push_back(real'(b == 0 ? model.gps_raw[0][n] : model.glo_raw[0][n]) / scale);
        im.push_back(real'(b == 0 ? model.gps_raw[1][n] : model.glo_raw[1][n]) / scale);
      end else begin
        iq_t s = model.sample(b == 0 ? BAND_GPS : BAND_GLO, n);
        re.push_back(real'(s.i));
        im.push_back(real'(s.q));
      end
    end
  endfunction

  // Amplitude of a tone of the generator in band samples first to last of band b
  function real tone_amplitude(lmk_tone tone, int b, longint first, real re[$], real im[$]);
    int unsigned d = (b == 0) ? 4 : 2;
    bit [31:0] fcw = (b == 0) ? gps_fcw : glo_fcw;
    real sum_re = 0.0;
    real sum_im = 0.0;
    foreach (re[k]) begin
      longint unsigned m = d * longint'(first + k);
      bit [31:0] mixer = fcw * 32'(m);
      real cycles = tone.cycles_at(m, INPUT_RATE) - real'(mixer) / 4294967296.0;
      real angle = 6.283185307179586 * (cycles - $floor(cycles));
      sum_re += re[k] * $cos(angle) + im[k] * $sin(angle);
      sum_im += im[k] * $cos(angle) - re[k] * $sin(angle);
    end
    return $sqrt(sum_re * sum_re + sum_im * sum_im) / real'(re.size());
  endfunction

  // C/N0 in dB-Hz of band b, averaged over the satellites of the band, from 1 ms sums against the
  // generator's truth from ms first_ms for ms_count ms. The noise is taken from 48 replicas at
  // code offsets of 40 chips and more.
  function real cn0_db(int a, int b, longint first_n, real re[$], real im[$], int ms_count);
    int unsigned d = (b == 0) ? 4 : 2;
    int unsigned per_ms = 40_000 / d;
    bit [31:0] fcw = (b == 0) ? gps_fcw : glo_fcw;
    int sats[$] = (b == 0) ? gps_sats : glo_sats;
    real signal_sum = 0.0;
    real noise_sum = 0.0;
    int noise_count = 0;
    foreach (sats[i]) begin
      int s = sats[i];
      lmk_sat sat = env.gen.sats[s];
      real prompt_re[$];
      real prompt_im[$];
      real mean_re = 0.0;
      real mean_im = 0.0;
      for (int ms = 0; ms < ms_count; ms++) begin
        real p_re = 0.0;
        real p_im = 0.0;
        real o_re[48];
        real o_im[48];
        foreach (o_re[j]) begin
          o_re[j] = 0.0;
          o_im[j] = 0.0;
        end
        for (int k = 0; k < per_ms; k++) begin
          int index = ms * per_ms + k;
          longint unsigned m = d * longint'(first_n + index);
          bit [31:0] mixer = fcw * 32'(m);
          real chips = env.gen.code_chips(s, a, m);
          real cycles = env.gen.carrier_cycles(s, a, m) - real'(mixer) / 4294967296.0;
          real angle = 6.283185307179586 * (cycles - $floor(cycles));
          real w_re = re[index] * $cos(angle) + im[index] * $sin(angle);
          real w_im = im[index] * $cos(angle) - re[index] * $sin(angle);
          if (sat.chip_sign(chips)) begin
            p_re -= w_re;
            p_im -= w_im;
          end else begin
            p_re += w_re;
            p_im += w_im;
          end
          for (int j = 0; j < 48; j++) begin
            if (sat.chip_sign(chips + 40.0 + 9.0 * j)) begin
              o_re[j] -= w_re;
              o_im[j] -= w_im;
            end else begin
              o_re[j] += w_re;
              o_im[j] += w_im;
            end
          end
        end
        mean_re += p_re / ms_count;
        mean_im += p_im / ms_count;
        foreach (o_re[j]) begin
          noise_sum += o_re[j] * o_re[j] + o_im[j] * o_im[j];
          noise_count++;
        end
      end
      signal_sum += mean_re * mean_re + mean_im * mean_im;
    end
    begin
      real noise = noise_sum / noise_count;
      real signal = signal_sum / sats.size() - noise / ms_count;
      if (signal <= 0.0) return -99.0;
      return 10.0 * $log10(signal / noise * 1000.0);
    end
  endfunction

  // RING SHIFTS
  // Picks each band's ring shift of antenna a so that the band samples run near 2.5 LSB rms, from
  // the model's filter sums over the last 0.1 ms.
  task set_shifts(int a);
    lmk_model_dfe model = run_model(a, 1'b1, 1'b0, 1'b1);
    for (int b = 0; b < 2; b++) begin
      longint count = (b == 0) ? model.gps_raw[0].size() : model.glo_raw[0].size();
      longint span = (b == 0) ? 1000 : 2000;
      real power = 0.0;
      int shift;
      for (longint n = count - span; n < count; n++) begin
        real wi = real'(b == 0 ? model.gps_raw[0][n] : model.glo_raw[0][n]);
        real wq = real'(b == 0 ? model.gps_raw[1][n] : model.glo_raw[1][n]);
        power += (wi * wi + wq * wq) / 2.0;
      end
      shift = int'($floor($ln($sqrt(power / span) / 2.5) / $ln(2.0) + 0.5)) - 4;
      if (shift < 0) shift = 0;
      if (shift > 15) shift = 15;
      if (b == 0) gps_shift[a] = shift;
      else glo_shift[a] = shift;
    end
    write_shift(a);
  endtask

  // FLOATING-POINT NOTCH
  // Files of the NumPy runs carry the seed, so that runs of one test with several seeds can share
  // the build folder
  function string file_stem(int tone_antenna);
    int seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    return $sformatf("build/%s_%0d_seed%0d", name, tone_antenna, seed);
  endfunction

  static function int rail(bit [3:0] value);
    return value[3] ? int'(value) - 16 : int'(value);
  endfunction

  // Writes the quantized input of the tone antenna and its reference from input sample 0 on, and
  // runs the NumPy model's floating-point notch on it. Returns its C/N0 loss in dB for the band over
  // ms_count 1 ms sums from ms first_ms, or a negative value when the model could not run.
  task float_loss(int tone_antenna, int reference, int b, int first_ms, int ms_count, int unsigned radius,
                  int unsigned step, int unsigned engage, int unsigned release_shift, output real loss);
    string input_name = {file_stem(tone_antenna), "_float_input.txt"};
    string output_name = {file_stem(tone_antenna), "_float_output.txt"};
    int sats[$] = (b == 0) ? gps_sats : glo_sats;
    int file;
    int status;
    longint count = lmk_dfe_probe_pkg::lmk_dfe_log::raw[tone_antenna].size();
    loss = -1.0;
    file = $fopen(input_name, "w");
    if (file == 0) begin
      fail($sformatf("cannot write %s", input_name));
      return;
    end
    foreach (sats[i]) begin
      lmk_sat sat = env.gen.sats[sats[i]];
      real rate = sat.chip_rate() * (1.0 + sat.doppler / sat.carrier_hz());
      $fdisplay(file, "sat %s %0d %.9f %.6f %.6f %.9f", b == 0 ? "gps" : "glo", sat.prn, sat.code_chips, rate,
                sat.carrier_hz() - 1590.0e6 + sat.doppler, sat.carr_cycles);
    end
    $fdisplay(file, "mixer %0d", b == 0 ? gps_fcw : glo_fcw);
    $fdisplay(file, "notch %0d %0d %0d %0d", radius, step, engage, release_shift);
    for (longint k = 0; k < count; k++) begin
      bit [7:0] x = lmk_dfe_probe_pkg::lmk_dfe_log::raw[tone_antenna][k];
      bit [7:0] y = lmk_dfe_probe_pkg::lmk_dfe_log::raw[reference][k];
      $fdisplay(file, "%0d %0d %0d %0d", rail(x[7:4]), rail(x[3:0]), rail(y[7:4]), rail(y[3:0]));
    end
    $fclose(file);
    status = $system($sformatf("python3 dv/py/notch_float.py --input %s --first-ms %0d --ms %0d > %s",
                               input_name, first_ms, ms_count, output_name));
    if (status != 0) begin
      fail($sformatf("the floating-point notch model failed (%0d), see %s", status, output_name));
      return;
    end
    file = $fopen(output_name, "r");
    while (!$feof(file)) begin
      string line;
      real value;
      void'($fgets(line, file));
      if ($sscanf(line, "LOSS %f", value) == 1) loss = value;
    end
    $fclose(file);
    if (loss < 0.0) fail($sformatf("no loss in %s", output_name));
  endtask

  // Loading, quantization error and floor rise of the input that float_loss wrote for the tone
  // antenna, from the NumPy analysis, printed as figures
  task floor_figures(int tone_antenna, real target_share, int first);
    string input_name = {file_stem(tone_antenna), "_float_input.txt"};
    string output_name = {file_stem(tone_antenna), "_floor.txt"};
    int file;
    int status;
    int lines = 0;
    status = $system($sformatf("python3 dv/py/tone_floor.py --input %s --target-share %.4f --first %0d > %s",
                               input_name, target_share, first, output_name));
    if (status != 0) begin
      fail($sformatf("the floor analysis failed (%0d), see %s", status, output_name));
      return;
    end
    file = $fopen(output_name, "r");
    while (!$feof(file)) begin
      string line;
      void'($fgets(line, file));
      if (line.len() > 1) begin
        $write("FIGURE %s antenna %0d input: %s", name, tone_antenna, line);
        if (line.substr(0, 3) == "LOSS") lines++;
      end
    end
    $fclose(file);
    if (lines != 1) fail($sformatf("no floor loss in %s", output_name));
  endtask

endclass

class lmk_dfe_tests;

  // AGC setting for a tone antenna, in top-bin counts of a 256-strobe window (512 counts)
  localparam int unsigned TONE_AGC_TARGET = 180;
  localparam int unsigned TONE_AGC_DEADBAND = 40;

  static task run(input string name, input lmk_env env, output bit found);
    found = 1'b1;
    case (name)
      "track_dfe_off_exact": dfe_off_exact(env, name);
      "track_dfe_tone30":    dfe_tone(env, name, 30.0, 5.0);
      "track_dfe_tone20":    dfe_tone(env, name, 20.0, 5.0, 1'b1);
      "track_dfe_tone20_default": dfe_tone(env, name, 20.0, 5.0);
      "track_dfe_pulses":    dfe_pulses(env, name, 1'b0, 4.0);
      "track_dfe_tone_pulses": dfe_pulses(env, name, 1'b1, 3.0);
      "track_dfe_changes":   dfe_changes(env, name);
      "track_dfe_reset":     dfe_reset(env, name);
      default: found = 1'b0;
    endcase
  endtask

  static task report(lmk_dfe_bench bench);
    bench.finish();
  endtask

  // BOTH FEATURES OFF
  // Noise, satellites and random mixer words and DC shifts on the four antennas with the blanker
  // and both sections at their reset values. Every ring sample must equal the model's, and every
  // ring sample equal release 1.0's for the same input apart from the band samples that reach
  // input samples 1 to 7, which run on the reset mixer word, and every done pulse must follow the
  // strobe of its completing sample by 26 cycles. Simulated length 1.5 ms.
  static task dfe_off_exact(lmk_env env, string name);
    lmk_dfe_bench bench = new(env, name);
    int unsigned gains[NUM_ANT] = '{40, 44, 48, 52};
    real shares[NUM_ANT] = '{10.0, 10.0, 10.0, 10.0};
    env.max_cycles = 64'(3) * 80_000;
    bench.add_sats(2, 48.0);
    bench.gps_fcw = $urandom;
    bench.glo_fcw = $urandom;
    bench.setup(gains, shares);
    for (int a = 0; a < NUM_ANT; a++) begin
      bench.gps_shift[a] = 8 + $urandom_range(4);
      bench.glo_shift[a] = 8 + $urandom_range(4);
      bench.write_shift(a);
      env.host.write(bench.dfe_reg(a, lmk_reg_pkg::ADDR_DFE_DC_CTRL), 32'($urandom_range(1) ? 0 : 4 + a));
    end
    bench.start();
    bench.wait_ms(1.5);

    for (int a = 0; a < NUM_ANT; a++) begin
      lmk_model_dfe model = bench.run_model(a);
      lmk_model_dfe release_model = bench.run_model(a, 1'b0, 1'b1);
      int early;
      void'(bench.compare_rings(a, model, "model"));
      void'(bench.compare_rings(a, release_model, "release 1.0", 4, 7));
      early = bench.compare_rings(a, release_model, "release 1.0 from sample 0", 0, 0, 1'b0);
      $display("FIGURE %s antenna %0d: ring equal to release 1.0 from GPS band sample 4 and GLONASS 7 on, %0d of the earlier samples differ (target: every sample equal)",
               name, a, early);
      bench.check_done(a);
    end
    report(bench);
  endtask

  // TONE
  // A tone tone_db above the input noise in the GPS band on antenna 0 and in the GLONASS band on
  // antenna 2, with both sections automatic at their reset fields; antennas 1 and 3 take the same
  // noise and satellites without the tone. Checks the engage, the attenuation at the tone 1 ms
  // after the start, the C/N0 loss against the reference antenna, with the notch off and with the
  // floating-point notch on the same input beside it, and every ring sample against the model.
  // With tone_agc set, software moves the AGC of a tone antenna to the tone setting of the front-end
  // section as soon as its section 0 engages, and the 3 dB target applies there. Simulated length
  // run_ms.
  static task dfe_tone(lmk_env env, string name, real tone_db, real run_ms, bit tone_agc = 1'b0);
    lmk_dfe_bench bench = new(env, name);
    lmk_tone tones[2];
    int unsigned gains[NUM_ANT];
    real shares[NUM_ANT] = '{10.0, 10.0, 10.0, 10.0};
    int tone_ant[2] = '{0, 2};
    bit [31:0] status;
    bit [31:0] irq;
    longint unsigned engaged_cycle[2] = '{0, 0};
    int ms_first = 2;
    int ms_count = int'($floor(run_ms)) - ms_first;
    int unsigned gain_changes[2] = '{0, 0};
    int unsigned gain_reads = 0;
    bit [31:0] gain_value[2];
    bit [31:0] gain_last[2];
    string agc_note = ", AGC at the test's 10 % setting";

    env.max_cycles = 64'(int'(run_ms) + 2) * 80_000;
    if (tone_agc) agc_note = ", AGC at the tone setting";
    bench.add_sats(10, 45.0);
    env.gen.shared_noise = 1'b1;
    env.gen.lsb_at_zero = 0.12;
    for (int t = 0; t < 2; t++) begin
      tones[t] = new();
      tones[t].power_db = tone_db;
      tones[t].freq_hz = (t == 0) ? -14.58e6 + 0.35e6 : 12.0e6 + 0.8e6;
      tones[t].antennas = 4'(1 << tone_ant[t]);
      tones[t].phase_cycles = 0.37;
      env.gen.add_tone(tones[t]);
    end
    // Gains near the AGC's result, a tone held at about 6 LSB and noise at about 3.3 LSB rms
    for (int a = 0; a < NUM_ANT; a++) begin
      real scale = (a == 0 || a == 2) ? 6.0 / tones[0].amplitude() : 3.3;
      gains[a] = int'($floor(20.0 * $log10(scale / env.gen.lsb_at_zero) / 0.5 + 0.5));
      if (gains[a] > 63) gains[a] = 63;
    end
    bench.setup(gains, shares);
    for (int t = 0; t < 2; t++)
      for (int s = 0; s < 2; s++)
        env.host.write(bench.notch_reg(tone_ant[t], s, lmk_dfe_bench::SECTION_CTRL),
                       lmk_dfe_bench::NOTCH_CTRL_RESET | 32'h2);
    env.host.write(R_IRQ_STATUS, 32'hFFFF_FFFF);
    bench.start();

    // Engage within 1 ms, and ring shifts for every antenna at 1 ms
    while (env.cycle() < bench.start_cycle + 80_000) begin
      for (int t = 0; t < 2; t++) begin
        env.host.read(bench.blank_reg(tone_ant[t], lmk_reg_pkg::ADDR_NOTCH_STATUS), status);
        if (status[0] && engaged_cycle[t] == 0) begin
          engaged_cycle[t] = env.cycle();
          if (tone_agc) begin
            env.host.write(bench.dfe_reg(tone_ant[t], lmk_reg_pkg::ADDR_DFE_AGC_TARGET), TONE_AGC_TARGET);
            env.host.write(bench.dfe_reg(tone_ant[t], lmk_reg_pkg::ADDR_DFE_AGC_DEADBAND), TONE_AGC_DEADBAND);
          end
        end
      end
      env.wait_cycles(400);
    end
    env.host.read(R_IRQ_STATUS, irq);
    for (int t = 0; t < 2; t++) begin
      if (engaged_cycle[t] == 0) bench.fail($sformatf("antenna %0d: section 0 not engaged within 1 ms", tone_ant[t]));
      else $display("FIGURE %s antenna %0d: section 0 engaged %.3f ms after the first strobe (target 1 ms)", name,
                    tone_ant[t], real'(engaged_cycle[t] - bench.start_cycle) / 80_000.0);
    end
    if (!irq[lmk_reg_pkg::IRQ_NOTCH_LSB]) bench.fail("IRQ_STATUS NOTCH not set after the sections engaged");
    for (int a = 0; a < NUM_ANT; a++) bench.set_shifts(a);

    // Gain of the tone antennas once per AGC window over the C/N0 span
    bench.wait_ms(real'(ms_first) - 1.0);
    for (int t = 0; t < 2; t++) env.host.read(bench.dfe_reg(tone_ant[t], lmk_reg_pkg::ADDR_DFE_GAIN), gain_last[t]);
    while (env.cycle() < bench.start_cycle + longint'(run_ms * 80_000.0)) begin
      env.wait_cycles(512);
      gain_reads++;
      for (int t = 0; t < 2; t++) begin
        env.host.read(bench.dfe_reg(tone_ant[t], lmk_reg_pkg::ADDR_DFE_GAIN), gain_value[t]);
        if (gain_value[t] != gain_last[t]) gain_changes[t]++;
        gain_last[t] = gain_value[t];
      end
    end
    for (int t = 0; t < 2; t++)
      $display("FIGURE %s antenna %0d: gain word changed in %0d of %0d reads one AGC window apart over the C/N0 span, last %0d (%s)",
               name, tone_ant[t], gain_changes[t], gain_reads, gain_last[t][5:0],
               tone_agc ? $sformatf("AGC_TARGET %0d, AGC_DEADBAND %0d from the engage", TONE_AGC_TARGET, TONE_AGC_DEADBAND)
                        : $sformatf("AGC at the test's 10 %% setting"));

    for (int t = 0; t < 2; t++) begin
      int a = tone_ant[t];
      int b = t;                  // GPS tone on antenna 0, GLONASS on antenna 2
      int unsigned d = (b == 0) ? 4 : 2;
      lmk_model_dfe model = bench.run_model(a);
      lmk_model_dfe off_model = bench.run_model(a, 1'b0, 1'b0, 1'b1);
      lmk_model_dfe reference = bench.run_model(a + 1);
      lmk_model_dfe raw_model = bench.run_model(a, 1'b1, 1'b0, 1'b1);
      longint first_n = longint'(40_000.0 * 1.0) / d;
      longint span = 10_000 / d;
      real re[$];
      real im[$];
      real on_level;
      real off_level;
      real attenuation;
      real loss;
      real off_loss;
      real float_value;
      real cn0_ref;
      real cn0_tone;
      real cn0_off;
      longint ms_n = longint'(40_000.0 * ms_first) / d;

      void'(bench.compare_rings(a, model, "model"));
      void'(bench.compare_rings(a + 1, reference, "model"));
      bench.check_done(a);

      // Attenuation at the tone over 0.25 ms from 1 ms on, in the filter sums of the model, which
      // the rings have matched, against those without the notch
      bench.model_values(raw_model, b, first_n, first_n + span - 1, 1'b1, re, im);
      on_level = bench.tone_amplitude(tones[t], b, first_n, re, im);
      bench.model_values(off_model, b, first_n, first_n + span - 1, 1'b1, re, im);
      off_level = bench.tone_amplitude(tones[t], b, first_n, re, im);
      attenuation = 20.0 * $log10(off_level / (on_level + 1.0e-9));
      $display("FIGURE %s antenna %0d: attenuation at the tone %.1f dB at 1 ms (target 30 dB at 30 dB)", name, a,
               attenuation);
      if (tone_db >= 30.0 && attenuation < 30.0)
        bench.fail($sformatf("antenna %0d: %.1f dB at the tone at 1 ms, target 30 dB", a, attenuation));

      // C/N0 against the reference antenna, with the notch off beside it
      bench.ring_values(a + 1, b, ms_n, ms_n + ms_count * 10_000 * 4 / d - 1, re, im);
      cn0_ref = bench.cn0_db(a + 1, b, ms_n, re, im, ms_count);
      bench.ring_values(a, b, ms_n, ms_n + ms_count * 10_000 * 4 / d - 1, re, im);
      cn0_tone = bench.cn0_db(a, b, ms_n, re, im, ms_count);
      bench.model_values(off_model, b, ms_n, ms_n + ms_count * 10_000 * 4 / d - 1, 1'b0, re, im);
      cn0_off = bench.cn0_db(a, b, ms_n, re, im, ms_count);
      loss = cn0_ref - cn0_tone;
      off_loss = cn0_ref - cn0_off;
      bench.float_loss(a, a + 1, b, ms_first, ms_count, 6, 16, 3, 5, float_value);
      bench.floor_figures(a, tone_agc ? real'(TONE_AGC_TARGET) / 512.0 : shares[a] / 100.0, ms_first * 40_000);
      $display("FIGURE %s antenna %0d %s: C/N0 %.2f dB-Hz without the tone, %.2f with the tone and the notch, %s with the notch off",
               name, a, b == 0 ? "GPS" : "GLONASS", cn0_ref, cn0_tone,
               cn0_off < -90.0 ? "no correlation peak" : $sformatf("%.2f", cn0_off));
      $display("FIGURE %s antenna %0d: C/N0 loss %.2f dB with the notch, %s with the notch off, %.2f dB with the floating-point notch on the same input (targets: 3 dB at 20 dB with the tone setting of the AGC, within 1 dB of the floating-point notch at 30 dB)%s",
               name, a, loss, cn0_off < -90.0 ? "the whole signal" : $sformatf("%.2f dB", off_loss), float_value,
               agc_note);
      if (tone_db < 30.0 && tone_agc && loss > 3.0)
        bench.fail($sformatf("antenna %0d: C/N0 loss %.2f dB, target 3 dB", a, loss));
      if (tone_db >= 30.0 && float_value >= 0.0 && loss > float_value + 1.0)
        bench.fail($sformatf("antenna %0d: C/N0 loss %.2f dB, %.2f dB above the floating-point notch, target 1 dB",
                             a, loss, loss - float_value));
    end
    report(bench);
  endtask

  // PULSES
  // Pulses of 10 us every 100 us, 40 dB above the noise, on antennas 0 and 2 with the blanker on,
  // and with a tone 30 dB above the noise in the GPS band on antenna 0 when with_tone is set.
  // Antennas 1 and 3 take the same noise and satellites alone. Checks the C/N0 loss with blanking
  // against the reference antenna, the tone's attenuation across the pulse train and every ring
  // sample against the model. Simulated length run_ms.
  static task dfe_pulses(lmk_env env, string name, bit with_tone, real run_ms);
    lmk_dfe_bench bench = new(env, name);
    lmk_pulse_train trains[2];
    lmk_tone tone;
    int unsigned gains[NUM_ANT];
    real shares[NUM_ANT];
    real ms_first = 1.0;
    int ms_count = int'($floor(run_ms - ms_first));
    bit [31:0] count_value;

    env.max_cycles = 64'(int'(run_ms) + 2) * 80_000;
    bench.add_sats(10, 45.0);
    env.gen.shared_noise = 1'b1;
    env.gen.lsb_at_zero = 0.12;
    for (int t = 0; t < 2; t++) begin
      trains[t] = new();
      trains[t].antennas = 4'(1 << (2 * t));
      trains[t].first_sample = 1000 + 37 * t;
      env.gen.add_pulses(trains[t]);
    end
    if (with_tone) begin
      tone = new();
      tone.power_db = 30.0;
      tone.freq_hz = -14.58e6 + 0.35e6;
      tone.antennas = 4'b0001;
      env.gen.add_tone(tone);
    end
    // Noise near 2 LSB rms on the blanked antennas, so that noise alone rarely reaches 7
    for (int a = 0; a < NUM_ANT; a++) begin
      real scale = (with_tone && a == 0) ? 5.5 / $sqrt(2000.0) : 2.0;
      shares[a] = (with_tone && a == 0) ? 5.0 : 0.6;
      gains[a] = int'($floor(20.0 * $log10(scale / env.gen.lsb_at_zero) / 0.5 + 0.5));
    end
    bench.setup(gains, shares);
    for (int a = 0; a < NUM_ANT; a += 2)
      env.host.write(bench.blank_reg(a, lmk_reg_pkg::ADDR_BLANK_CTRL), bench.blank_ctrl(1'b1, 7, 8, 8));
    env.host.write(bench.blank_reg(0, lmk_reg_pkg::ADDR_BLANK_WINDOW), 32'h4);
    if (with_tone)
      for (int s = 0; s < 2; s++)
        env.host.write(bench.notch_reg(0, s, lmk_dfe_bench::SECTION_CTRL), lmk_dfe_bench::NOTCH_CTRL_RESET | 32'h2);
    bench.start();
    bench.wait_ms(0.5);
    for (int a = 0; a < NUM_ANT; a++) bench.set_shifts(a);
    bench.wait_ms(run_ms - 0.5);
    env.host.read(bench.blank_reg(0, lmk_reg_pkg::ADDR_BLANK_COUNT), count_value);
    $display("FIGURE %s antenna 0: BLANK_COUNT %0d of 4096 strobes in the last window (%.1f %%)", name,
             count_value[15:0], 100.0 * real'(count_value[15:0]) / 4096.0);
    if (count_value[15:0] < 400) bench.fail($sformatf("BLANK_COUNT %0d, the pulses alone blank 410 a window", count_value));

    for (int a = 0; a < NUM_ANT; a++) begin
      lmk_model_dfe model = bench.run_model(a);
      void'(bench.compare_rings(a, model, "model"));
      bench.check_done(a);
      if (a == 0) begin
        if (model.blank_count != count_value[15:0] && model.blank_windows > 0)
          $display("%s: BLANK_COUNT read %0d, the model's last window %0d (the read may fall before it)", name,
                   count_value[15:0], model.blank_count);
      end
    end

    for (int b = 0; b < 2; b++) begin
      int unsigned d = (b == 0) ? 4 : 2;
      longint ms_n = longint'(40_000.0 * ms_first) / d;
      longint last = ms_n + ms_count * 40_000 / d - 1;
      real re[$];
      real im[$];
      for (int t = 0; t < 2; t++) begin
        int a = 2 * t;
        real cn0_ref;
        real cn0_blank;
        bench.ring_values(a + 1, b, ms_n, last, re, im);
        cn0_ref = bench.cn0_db(a + 1, b, ms_n, re, im, ms_count);
        bench.ring_values(a, b, ms_n, last, re, im);
        cn0_blank = bench.cn0_db(a, b, ms_n, re, im, ms_count);
        if (with_tone && a == 0) continue;
        $display("FIGURE %s antenna %0d %s: C/N0 loss %.2f dB with blanking (%.2f against %.2f dB-Hz), target 1.5 dB",
                 name, a, b == 0 ? "GPS" : "GLONASS", cn0_ref - cn0_blank, cn0_blank, cn0_ref);
        if (!with_tone && cn0_ref - cn0_blank > 1.5)
          bench.fail($sformatf("antenna %0d: C/N0 loss %.2f dB with blanking, target 1.5 dB", a, cn0_ref - cn0_blank));
      end
    end

    if (with_tone) begin
      lmk_model_dfe off_model = bench.run_model(0, 1'b0, 1'b0, 1'b1);
      longint first_n = longint'(40_000.0 * ms_first) / 4;
      longint last_n = first_n + ms_count * 10_000 - 1;
      real re[$];
      real im[$];
      real on_level;
      real off_level;
      bench.ring_values(0, 0, first_n, last_n, re, im);
      on_level = bench.tone_amplitude(tone, 0, first_n, re, im);
      bench.model_values(off_model, 0, first_n, last_n, 1'b1, re, im);
      off_level = bench.tone_amplitude(tone, 0, first_n, re, im);
      $display("FIGURE %s antenna 0: tone attenuated by %.1f dB across the pulse train, %0d ms from %.1f ms (target 24 dB)",
               name, 20.0 * $log10(off_level / (on_level + 1.0e-9)), ms_count, ms_first);
      if (20.0 * $log10(off_level / (on_level + 1.0e-9)) < 24.0)
        bench.fail($sformatf("tone attenuated by %.1f dB across the pulses, target 24 dB",
                             20.0 * $log10(off_level / (on_level + 1.0e-9))));
    end
    report(bench);
  endtask

  // MODE AND FREQUENCY CHANGES
  // A tone with a satellite on antenna 0 while the host changes modes, frequencies, radius, step,
  // thresholds, the blanker and a mixer word at random times. Antenna 2 blanks 255 samples after
  // every sample at -8, and antenna 3 blanks every sample over windows of 65,536 strobes, so its
  // second window saturates BLANK_COUNT. Every ring sample of every antenna must equal the model's,
  // which takes each field on the cycle it reaches the front end. Simulated length 3.5 ms.
  static task dfe_changes(lmk_env env, string name);
    lmk_dfe_bench bench = new(env, name);
    lmk_tone tone = new();
    int unsigned gains[NUM_ANT] = '{6, 6, 58, 58};
    real shares[NUM_ANT] = '{10.0, 10.0, 10.0, 10.0};
    int unsigned changes = 0;
    bit [31:0] count_value;

    env.max_cycles = 64'(6) * 80_000;
    bench.add_sats(2, 48.0);
    env.gen.lsb_at_zero = 0.12;
    tone.power_db = 25.0;
    tone.freq_hz = 3.1e6;
    tone.sweep_hz_per_s = 2.0e8;
    tone.antennas = 4'b0011;
    env.gen.add_tone(tone);
    bench.setup(gains, shares);
    for (int s = 0; s < 2; s++)
      env.host.write(bench.notch_reg(0, s, lmk_dfe_bench::SECTION_CTRL), lmk_dfe_bench::NOTCH_CTRL_RESET | 32'h2);
    env.host.write(bench.blank_reg(2, lmk_reg_pkg::ADDR_BLANK_CTRL), bench.blank_ctrl(1'b1, 8, 8, 255));
    env.host.write(bench.blank_reg(3, lmk_reg_pkg::ADDR_BLANK_CTRL), bench.blank_ctrl(1'b1, 0, 0, 0));
    env.host.write(bench.blank_reg(3, lmk_reg_pkg::ADDR_BLANK_WINDOW), 32'h8);
    bench.start();
    bench.wait_ms(0.3);
    while (env.cycle() < bench.start_cycle + 200_000) begin
      int a = $urandom_range(1);
      int s = $urandom_range(1);
      case ($urandom_range(7))
        0, 1: env.host.write(bench.notch_reg(a, s, lmk_dfe_bench::SECTION_CTRL),
                             bench.notch_ctrl($urandom_range(3), $urandom_range(15), $urandom_range(8, 24),
                                              $urandom_range(1, 5), $urandom_range(3, 8)));
        2: env.host.write(bench.notch_reg(a, s, lmk_dfe_bench::SECTION_FREQ),
                          bench.hz_word(tone.freq_at(env.fe.strobes, 40.0e6) + real'($urandom_range(20_000)) - 10_000.0));
        3: env.host.write(bench.notch_reg(a, s, lmk_dfe_bench::SECTION_FREQ), $urandom);
        4: env.host.write(bench.blank_reg(a, lmk_reg_pkg::ADDR_BLANK_CTRL),
                          bench.blank_ctrl($urandom_range(1), $urandom_range(5, 17), $urandom_range(15), $urandom_range(40)));
        5: env.host.write(bench.dfe_reg(a, lmk_reg_pkg::ADDR_DFE_GLO_FCW), bench.glo_fcw + 32'($urandom_range(4095)));
        6: env.host.write(bench.dfe_reg(a, lmk_reg_pkg::ADDR_DFE_GPS_FCW), bench.gps_fcw + 32'($urandom_range(4095)));
        7: env.host.write(bench.notch_reg(a, s, lmk_dfe_bench::SECTION_CTRL), lmk_dfe_bench::NOTCH_CTRL_RESET | 32'h2);
      endcase
      changes++;
      env.wait_cycles($urandom_range(0, 3000));
    end
    while (env.cycle() < bench.start_cycle + 280_000) env.wait_cycles(1000);
    env.host.read(bench.blank_reg(3, lmk_reg_pkg::ADDR_BLANK_COUNT), count_value);
    $display("%s: %0d field changes while samples ran", name, changes);
    for (int a = 0; a < NUM_ANT; a++) begin
      lmk_model_dfe model = bench.run_model(a);
      void'(bench.compare_rings(a, model, "model"));
      bench.check_done(a);
      if (a == 3) begin
        $display("%s: antenna 3 BLANK_COUNT %0d after %0d windows, the model's %0d", name, count_value,
                 model.blank_windows, model.blank_count);
        if (model.blank_windows != 2 || count_value != model.blank_count || count_value != 32'hFFFF)
          bench.fail($sformatf("antenna 3: BLANK_COUNT %0d, the model's %0d after %0d windows, expected 65535 after two",
                               count_value, model.blank_count, model.blank_windows));
      end
    end
    report(bench);
  endtask

  // RESET IN MID-TRAFFIC
  // Both features on under a tone and pulses, a reset of the whole block in mid-traffic, the first
  // access after it reading the interference registers at their reset values, then the same
  // set-up again from the reset state, checked against a fresh model. Simulated length 2 ms.
  static task dfe_reset(lmk_env env, string name);
    lmk_dfe_bench bench = new(env, name);
    lmk_tone tone = new();
    lmk_pulse_train train = new();
    int unsigned gains[NUM_ANT] = '{1, 58, 58, 58};
    real shares[NUM_ANT] = '{10.0, 10.0, 10.0, 10.0};
    bit [31:0] value;
    bit [1:0] resp;
    bit [15:0] first_addr;

    env.max_cycles = 64'(4) * 80_000;
    bench.add_sats(2, 48.0);
    env.gen.lsb_at_zero = 0.12;
    tone.power_db = 30.0;
    tone.freq_hz = -5.3e6;
    tone.antennas = 4'b0001;
    env.gen.add_tone(tone);
    train.antennas = 4'b0001;
    env.gen.add_pulses(train);
    bench.setup(gains, shares);
    env.host.write(bench.blank_reg(0, lmk_reg_pkg::ADDR_BLANK_CTRL), bench.blank_ctrl(1'b1, 8, 4, 4));
    for (int s = 0; s < 2; s++)
      env.host.write(bench.notch_reg(0, s, lmk_dfe_bench::SECTION_CTRL), lmk_dfe_bench::NOTCH_CTRL_RESET | 32'h2);
    bench.start();
    bench.wait_ms(1.2);
    begin
      lmk_model_dfe model = bench.run_model(0);
      void'(bench.compare_rings(0, model, "model before the reset"));
      if (model.sections[0].rises == 0) bench.fail("section 0 never engaged before the reset");
    end

    // Reset while strobes and the sections run; the first access is issued at once
    env.reset(7 + $urandom_range(5));
    first_addr = $urandom_range(1) ? bench.notch_reg(0, 0, lmk_dfe_bench::SECTION_CTRL)
                                   : bench.blank_reg(0, lmk_reg_pkg::ADDR_BLANK_CTRL);
    env.axil.read(first_addr, value, resp);
    if (resp != RESP_OKAY) bench.fail($sformatf("first access after reset answered %0d", resp));
    if (first_addr == bench.blank_reg(0, lmk_reg_pkg::ADDR_BLANK_CTRL)) begin
      if (value != lmk_reg_pkg::BLANK_CTRL_RESET)
        bench.fail($sformatf("first access: BLANK_CTRL %h, reset value %h", value, lmk_reg_pkg::BLANK_CTRL_RESET));
    end else if (value != lmk_dfe_bench::NOTCH_CTRL_RESET)
      bench.fail($sformatf("first access: NOTCH_CTRL %h, reset value %h", value, lmk_dfe_bench::NOTCH_CTRL_RESET));
    for (int a = 0; a < NUM_ANT; a++) begin
      env.host.read(bench.blank_reg(a, lmk_reg_pkg::ADDR_NOTCH_STATUS), value);
      if (value != 0) bench.fail($sformatf("antenna %0d: NOTCH_STATUS %h after reset", a, value));
      env.host.read(bench.blank_reg(a, lmk_reg_pkg::ADDR_BLANK_COUNT), value);
      if (value != 0) bench.fail($sformatf("antenna %0d: BLANK_COUNT %h after reset", a, value));
      for (int s = 0; s < 2; s++) begin
        env.host.read(bench.notch_reg(a, s, lmk_dfe_bench::SECTION_TRACK), value);
        if (value != 0) bench.fail($sformatf("antenna %0d section %0d: NOTCH_TRACK %h after reset", a, s, value));
        env.host.read(bench.notch_reg(a, s, lmk_dfe_bench::SECTION_POWER), value);
        if (value != 0) bench.fail($sformatf("antenna %0d section %0d: NOTCH_POWER %h after reset", a, s, value));
      end
    end
    env.host.read(R_IRQ_STATUS, value);
    if (value[lmk_reg_pkg::IRQ_NOTCH_LSB]) bench.fail("IRQ_STATUS NOTCH set after reset");

    // The reset let the strobes run on, so hold them while the block is set up again
    env.fe.period = 32'hFFFF_FFFF;
    env.wait_cycles(4);
    bench.setup(gains, shares, 1'b0);
    env.host.write(bench.blank_reg(0, lmk_reg_pkg::ADDR_BLANK_CTRL), bench.blank_ctrl(1'b1, 8, 4, 4));
    for (int s = 0; s < 2; s++)
      env.host.write(bench.notch_reg(0, s, lmk_dfe_bench::SECTION_CTRL), lmk_dfe_bench::NOTCH_CTRL_RESET | 32'h2);
    bench.start();
    bench.wait_ms(0.8);
    for (int a = 0; a < NUM_ANT; a++) begin
      lmk_model_dfe model = bench.run_model(a);
      void'(bench.compare_rings(a, model, "model after the reset"));
      bench.check_done(a);
    end
    report(bench);
  endtask

endclass
