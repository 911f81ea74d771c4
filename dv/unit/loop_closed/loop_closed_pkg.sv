// Band-stream signal, per-sample engine and run statistics of the closed-loop bench.
package loop_closed_pkg;

  import lmk_pkg::*;
  import lmk_ctx_pkg::*;

  localparam real TWO_PI = 6.283185307179586;
  localparam real LIGHT = 299792458.0;
  localparam real GRAVITY = 9.80665;
  localparam real GPS_CARRIER = 1575.42e6;
  localparam real GLO_CARRIER = 1602.0e6;
  localparam real GLO_CHANNEL = 0.5625e6;
  localparam real INPUT_RATE = 40.0e6;

  // SPREADING CODES
  class code_table;
    static bit gps[GPS_PRN_MAX+1][GPS_CODE_LEN];
    static bit glo[GLO_CODE_LEN];
    static bit built;

    // G2 phase selector taps, indexed by PRN
    static const int unsigned TAP_A[GPS_PRN_MAX+1] = '{0,
      2, 3, 4, 5, 1, 2, 1, 2, 3, 2, 3, 5, 6, 7, 8, 9, 1, 2, 3, 4,
      5, 6, 1, 4, 5, 6, 7, 8, 1, 2, 3, 4, 5, 4, 1, 2, 4};
    static const int unsigned TAP_B[GPS_PRN_MAX+1] = '{0,
      6, 7, 8, 9, 9, 10, 8, 9, 10, 3, 4, 6, 7, 8, 9, 10, 4, 5, 6, 7,
      8, 9, 3, 6, 7, 8, 9, 10, 6, 7, 8, 9, 10, 10, 7, 8, 10};

    static function void build();
      bit [10:1] g1;
      bit [10:1] g2;
      bit [9:1] r;
      if (built) return;
      for (int prn = GPS_PRN_MIN; prn <= GPS_PRN_MAX; prn++) begin
        g1 = '1;
        g2 = '1;
        for (int n = 0; n < GPS_CODE_LEN; n++) begin
          gps[prn][n] = g1[10] ^ g2[TAP_A[prn]] ^ g2[TAP_B[prn]];
          g1 = {g1[9:1], g1[3] ^ g1[10]};
          g2 = {g2[9:1], g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10]};
        end
      end
      r = '1;
      for (int n = 0; n < GLO_CODE_LEN; n++) begin
        glo[n] = r[7];
        r = {r[8:1], r[5] ^ r[9]};
      end
      built = 1;
    endfunction

    static function bit chip(band_e band, int unsigned prn, int unsigned index);
      return (band == BAND_GLO) ? glo[index] : gps[prn][index];
    endfunction
  endclass

  // BAND-STREAM SIGNAL
  // Truth is the transmission time ttx(t) = ttx0 + t - range(t) / c at receive time t. The band
  // stream carries the channel at its offset from the band centre plus the Doppler of the range
  // rate, as the front end delivers it, but without its filters.
  class band_signal;
    band_e       band;
    int unsigned prn;
    int          fdma;
    real         rate;          // band samples per second
    real         chip_rate;
    real         carrier;       // radio frequency of the channel
    real         offset;        // frequency of the channel in the band stream
    int unsigned length;
    real         ttx0;          // s
    real         speed;         // range rate, m/s
    real         accel;         // range acceleration from step_time on, m/s^2
    real         step_time;
    real         phase0;        // cycles
    real         cn0;           // dB-Hz
    bit          noise;
    real         scale;         // LSB per unit noise deviation
    real         level;         // noiseless amplitude, LSB
    bit          data[];

    function new(band_e band, int unsigned prn, int fdma);
      this.band = band;
      this.prn = prn;
      this.fdma = fdma;
      code_table::build();
      if (band == BAND_GPS) begin
        rate = INPUT_RATE / 4.0;
        chip_rate = 1.023e6;
        carrier = GPS_CARRIER;
        offset = 0.0;
        length = GPS_CODE_LEN;
      end else begin
        rate = INPUT_RATE / 2.0;
        chip_rate = 0.511e6;
        carrier = GLO_CARRIER + GLO_CHANNEL * fdma;
        offset = GLO_CHANNEL * fdma;
        length = GLO_CODE_LEN;
      end
      speed = 0.0;
      accel = 0.0;
      step_time = 1.0e9;
      noise = 1;
      cn0 = 45.0;
      scale = 2.0;
      level = 5.0;
    endfunction

    function void random_data(int unsigned bits);
      data = new[bits];
      foreach (data[b]) data[b] = $urandom_range(1);
    endfunction

    function real range_at(real t);
      real r = speed * t;
      if (t > step_time) r += 0.5 * accel * (t - step_time) * (t - step_time);
      return r;
    endfunction

    function real range_rate(real t);
      return speed + ((t > step_time) ? accel * (t - step_time) : 0.0);
    endfunction

    function real ttx(real t);
      return ttx0 + t - range_at(t) / LIGHT;
    endfunction

    function real carrier_cycles(real t);
      return phase0 + offset * t - carrier * range_at(t) / LIGHT;
    endfunction

    // Code position in chips since the time origin
    function real code_chips(real t);
      return ttx(t) * 1000.0 * length;
    endfunction

    function real carrier_hz(real t);
      return offset - carrier * range_rate(t) / LIGHT;
    endfunction

    function real code_hz(real t);
      return chip_rate * (1.0 - range_rate(t) / LIGHT);
    endfunction

    static function bit [3:0] quantize(real x);
      real r = $floor(x + 0.5);
      if (r > 7.0) r = 7.0;
      if (r < -8.0) r = -8.0;
      return 4'(int'(r));
    endfunction

    // Band samples 64b to 64b+63
    function void block(longint b, output iq_t samples[BLOCK_LEN]);
      real amp = noise ? scale * $sqrt(2.0 * (10.0 ** (cn0 / 10.0)) / rate) : level;
      for (int k = 0; k < BLOCK_LEN; k++) begin
        real t = real'(b * BLOCK_LEN + k) / rate;
        real ms = ttx(t) * 1000.0;
        longint epoch = longint'($floor(ms));
        int unsigned chip = int'($floor((ms - real'(epoch)) * length));
        int unsigned ms_in_bit = int'(epoch % 20);
        longint bit_index = epoch / 20;
        real phase = carrier_cycles(t);
        real angle = TWO_PI * (phase - $floor(phase));
        real a = amp;
        real si;
        real sq;
        if (chip >= length) chip = length - 1;
        if (code_table::chip(band, prn, chip)) a = -a;
        if (data.size() > 0 && data[bit_index % data.size()]) a = -a;
        if (band == BAND_GLO && ms_in_bit >= 10) a = -a;
        si = a * $cos(angle);
        sq = a * $sin(angle);
        if (noise) begin
          real u1 = (real'($urandom) + 1.0) / 4294967296.0;
          real u2 = real'($urandom) / 4294967296.0;
          real m = scale * $sqrt(-2.0 * $ln(u1));
          si += m * $cos(TWO_PI * u2);
          sq += m * $sin(TWO_PI * u2);
        end
        samples[k].i = quantize(si);
        samples[k].q = quantize(sq);
      end
    endfunction
  endclass

  // LATCH
  typedef struct {
    longint unsigned sample;    // band sample
    bit [31:0]       epoch;
    int unsigned     chip;
    bit [31:0]       frac;
    int unsigned     ms_in_bit;
    bit [63:0]       carr;
  } latch_rec_t;

  // PER-SAMPLE ENGINE
  // One slot of the engine, by the per-sample rule of the tracking path, with code steps of zero or
  // more and no partial, which is all the loops ask of it.
  class slot_engine;
    int unsigned     slot;
    bit [GEN_W-1:0]  generation;
    band_e           band;
    int unsigned     prn;
    int              fdma;
    int unsigned     length;
    int unsigned     decimation;

    bit [63:0]       carr;
    bit [31:0]       carr_rate;
    bit [31:0]       code_rate;
    bit [31:0]       epoch;
    int unsigned     chip;
    bit [31:0]       frac;
    bit [31:0]       last_raised;
    int unsigned     ms_in_bit;
    int unsigned     dump_cnt;
    int unsigned     int_len;
    int unsigned     spacing;
    bit              wipe;
    int unsigned     profile;
    bit              started;
    bit              first;
    bit              rate_applied;
    bit              mode_applied;
    int              total[6];

    // SHADOW CHANNELS
    bit              rate_pending;
    ctx_rate_a_t     rate_a;
    ctx_rate_b_t     rate_b;
    bit              mode_pending;
    ctx_mode_t       mode;
    int unsigned     late;
    int unsigned     applied;
    int unsigned     negative_steps;   // code steps below zero, which this engine does not take

    // TIC
    longint unsigned tic_period;   // band samples, 0 = none
    longint unsigned tic_offset;
    latch_rec_t      latches[$];

    static int       rot_cos[32];
    static int       rot_sin[32];

    function new(int unsigned slot, band_e band, int unsigned prn, int fdma);
      this.slot = slot;
      this.band = band;
      this.prn = prn;
      this.fdma = fdma;
      length = (band == BAND_GPS) ? GPS_CODE_LEN : GLO_CODE_LEN;
      decimation = (band == BAND_GPS) ? 4 : 2;
      for (int k = 0; k < 32; k++) begin
        rot_cos[k] = round_away(6.0 * $cos(TWO_PI * k / 32.0));
        rot_sin[k] = round_away(6.0 * $sin(TWO_PI * k / 32.0));
      end
      code_table::build();
      generation = 0;
      tic_period = 0;
    endfunction

    static function int round_away(real value);
      if (value >= 0) return $rtoi(value + 0.5);
      return -$rtoi(-value + 0.5);
    endfunction

    // Arm from a code position in chips and a carrier phase in cycles at the first sample
    function void arm(real chips, real cycles, real carr_hz, real code_hz, real rate,
                      int unsigned len, int unsigned prof);
      real whole = $floor(chips);
      longint position = longint'(whole);
      real cyc = $floor(cycles);
      generation++;
      epoch = 32'(position / length);
      chip = int'(position % length);
      frac = 32'(longint'((chips - whole) * 4294967296.0));
      carr = {32'(longint'(cyc)), 32'(longint'((cycles - cyc) * 4294967296.0))};
      carr_rate = 32'(longint'($floor(carr_hz / rate * 4294967296.0 + 0.5)));
      code_rate = 32'(longint'($floor(code_hz / rate * 4294967296.0 + 0.5)));
      last_raised = epoch;
      ms_in_bit = epoch % 20;
      int_len = len;
      dump_cnt = len;
      spacing = 4;
      wipe = band == BAND_GLO;
      profile = prof;
      started = 0;
      first = 1;
      rate_applied = 0;
      mode_applied = 0;
      rate_pending = 0;
      mode_pending = 0;
      late = 0;
      applied = 0;
      negative_steps = 0;
      total = '{0, 0, 0, 0, 0, 0};
    endfunction

    // Code position in chips, unwrapped
    function real code_position();
      return real'(epoch) * length + chip + real'(frac) / 4294967296.0;
    endfunction

    function real carrier_position();
      return real'($signed(carr[63:32])) + real'(carr[31:0]) / 4294967296.0;
    endfunction

    // The scheduler's checks of a rate commit, then the shadow words
    function bit take_commit(rate_commit_t c);
      if (c.generation != generation || rate_pending) return 0;
      rate_pending = 1;
      rate_a = c.rate_a;
      rate_b = c.rate_b;
      return 1;
    endfunction

    function void take_mode(ctx_mode_t m);
      mode_pending = 1;
      mode = m;
    endfunction

    function void code_add(bit [31:0] step);
      longint value = longint'(frac) + longint'(step);
      if (value >= (longint'(1) << 32)) begin
        value -= longint'(1) << 32;
        if (chip == length - 1) begin
          chip = 0;
          epoch++;
        end else chip++;
      end
      frac = value[31:0];
    endfunction

    function dump_t form_dump(longint unsigned n, int unsigned ended_len, int unsigned ended_profile);
      dump_t d = '0;
      d.valid = 1'b1;
      d.kind = DUMP_KIND_DUMP;
      d.slot = SLOT_W'(slot);
      d.generation = generation;
      d.band = band;
      d.sample_time = n * decimation;
      d.epoch = last_raised;
      d.int_len = LEN_W'(ended_len);
      d.profile = PROFILE_W'(ended_profile);
      d.flags.first = first;
      d.total.e_i = total[0];
      d.total.e_q = total[1];
      d.total.p_i = total[2];
      d.total.p_q = total[3];
      d.total.l_i = total[4];
      d.total.l_q = total[5];
      first = 0;
      return d;
    endfunction

    // Fields taken after the updates of the dump's sample
    function void finish_dump(ref dump_t d);
      d.carr_rate = carr_rate;
      d.code_rate = code_rate;
      d.rate_applied = rate_applied;
      d.mode_applied = mode_applied;
      d.setting.rate_hw = 1'b1;
      d.setting.fdma = FDMA_W'(fdma);
      d.setting.ms_in_bit = MS_W'(ms_in_bit);
      d.setting.int_len = LEN_W'(int_len);
      d.setting.spacing = SPACING_W'(spacing);
      d.setting.wipe = wipe;
      d.setting.profile = PROFILE_W'(profile);
    endfunction

    function void restart();
      total = '{0, 0, 0, 0, 0, 0};
      dump_cnt = int_len;
    endfunction

    function void run_block(longint b, input iq_t samples[BLOCK_LEN], ref dump_t dumps[$]);
      // LATE UPDATES
      if (rate_pending && $signed(rate_b.target - last_raised) <= 0) begin
        rate_pending = 0;
        rate_applied = ~rate_applied;
        late++;
      end
      if (mode_pending && $signed(mode.target - last_raised) <= 0) begin
        mode_pending = 0;
        mode_applied = ~mode_applied;
        late++;
      end

      for (int k = 0; k < BLOCK_LEN; k++) begin
        longint unsigned n = b * BLOCK_LEN + k;
        bit epoch_sample = 0;
        bit was_started = started;
        bit have_dump = 0;
        dump_t d;

        // EPOCH TEST
        if ($signed(epoch - last_raised) > 0) begin
          epoch_sample = 1;
          last_raised = epoch;
          ms_in_bit = (ms_in_bit + 1) % MS_IN_BIT;
        end

        if (epoch_sample) begin
          int unsigned ended_len = int_len;
          int unsigned ended_profile = profile;
          if (started) begin
            dump_cnt--;
            if (dump_cnt == 0) begin
              d = form_dump(n, ended_len, ended_profile);
              have_dump = 1;
              restart();
            end
          end else begin
            started = 1;
            restart();
          end

          // UPDATES
          if (mode_pending && mode.target == epoch) begin
            if (was_started && !have_dump) begin
              d = form_dump(n, ended_len, ended_profile);
              d.flags.short_int = 1'b1;
              have_dump = 1;
            end
            int_len = mode.int_len;
            spacing = mode.spacing;
            wipe = mode.wipe;
            profile = mode.profile;
            if (mode.align) ms_in_bit = mode.ms_in_bit;
            restart();
            mode_applied = ~mode_applied;
            mode_pending = 0;
          end
          if (rate_pending && rate_b.target == epoch) begin
            carr_rate = rate_a.carr_rate;
            code_rate = rate_a.code_rate;
            carr += {{32{rate_b.carr_step[15]}}, 16'(rate_b.carr_step), 16'h0};
            if (rate_b.code_step[15]) negative_steps++;
            else code_add({rate_b.code_step[14:0], 17'h0});
            rate_applied = ~rate_applied;
            rate_pending = 0;
            applied++;
          end
          if (have_dump) begin
            finish_dump(d);
            dumps.push_back(d);
          end
        end

        // MEASUREMENT LATCH
        if (tic_period != 0 && n % tic_period == tic_offset) begin
          latch_rec_t l;
          l.sample = n;
          l.epoch = epoch;
          l.chip = chip;
          l.frac = frac;
          l.ms_in_bit = ms_in_bit;
          l.carr = carr;
          latches.push_back(l);
        end

        // CORRELATION
        if (started) correlate(samples[k]);

        // ADVANCE
        carr += {{32{carr_rate[31]}}, carr_rate};
        code_add(code_rate);
      end
    endfunction

    function void correlate(iq_t s);
      int k = int'(carr[31:27]);
      int si = int'(s.i);
      int sq = int'(s.q);
      int ri = si * rot_cos[k] + sq * rot_sin[k];
      int rq = sq * rot_cos[k] - si * rot_sin[k];
      longint unsigned offset = (spacing == 0 ? 8 : spacing) * (longint'(1) << 29);
      int unsigned early = (chip + int'((longint'(frac) + offset) >> 32)) % length;
      int unsigned late_chip = (longint'(frac) >= offset) ? chip : (chip + length - 1) % length;
      if (band == BAND_GLO && wipe && ms_in_bit >= 10) begin
        ri = -ri;
        rq = -rq;
      end
      if (code_table::chip(band, prn, early)) begin
        total[0] -= ri;
        total[1] -= rq;
      end else begin
        total[0] += ri;
        total[1] += rq;
      end
      if (code_table::chip(band, prn, chip)) begin
        total[2] -= ri;
        total[3] -= rq;
      end else begin
        total[2] += ri;
        total[3] += rq;
      end
      if (code_table::chip(band, prn, late_chip)) begin
        total[4] -= ri;
        total[5] -= rq;
      end else begin
        total[4] += ri;
        total[5] += rq;
      end
    endfunction
  endclass

  // RUN STATISTICS
  class stat;
    longint n;
    real    sum;
    real    sum_sq;
    real    peak;

    function new();
      clear();
    endfunction

    function void clear();
      n = 0;
      sum = 0.0;
      sum_sq = 0.0;
      peak = 0.0;
    endfunction

    function void add(real x);
      n++;
      sum += x;
      sum_sq += x * x;
      if ((x < 0 ? -x : x) > peak) peak = (x < 0 ? -x : x);
    endfunction

    function void merge(stat other);
      n += other.n;
      sum += other.sum;
      sum_sq += other.sum_sq;
      if (other.peak > peak) peak = other.peak;
    endfunction

    function real mean();
      return n > 0 ? sum / n : 0.0;
    endfunction

    function real rms();
      return n > 0 ? $sqrt(sum_sq / n) : 0.0;
    endfunction

    function real sigma();
      real m = mean();
      real v = n > 1 ? (sum_sq - n * m * m) / (n - 1) : 0.0;
      return v > 0.0 ? $sqrt(v) : 0.0;
    endfunction
  endclass

endpackage
