// Band-stream signal, engine model and run statistics of the closed-loop bench.
package loop_closed_pkg;

  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_rec_pkg::*;
  import lmk_model_pkg::*;

  localparam real TWO_PI = 6.283185307179586;
  localparam real LIGHT = 299792458.0;
  localparam real GRAVITY = 9.80665;
  localparam real GPS_CARRIER = 1575.42e6;
  localparam real GLO_CARRIER = 1602.0e6;
  localparam real GLO_CHANNEL = 0.5625e6;
  localparam real INPUT_RATE = 40.0e6;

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
        if (lmk_model_code::chip(band, prn, chip)) a = -a;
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

  // ENGINE MODEL
  // The slots of the shared model's engine on antenna 0, run one block at a time on the bench's
  // band samples. The model's front end and round timing are left out: the bench writes the band
  // samples into the model's sample store and calls its slot processing for each block, and every
  // commit taken before a block is in the copy of that block's round.
  class engine_model;
    // The model reads band sample n at position n of its store, which would hold 600 MB over a
    // 30 s run. Its blocks are therefore numbered modulo RING_BLOCKS over a ring of that many
    // blocks, next_block is moved back at the wrap, and sample times are mapped back to the run.
    localparam longint RING_BLOCKS = 1024;
    localparam longint FIRST_BLOCK = 1;   // earliest start block of an arm with no block behind it

    lmk_model_track  track;
    longint unsigned clock;              // the model's cycle count, one per round here
    longint unsigned tic_period[NUM_SLOT];  // band samples, 0 = none
    longint unsigned tic_offset[NUM_SLOT];

    function new();
      lmk_model_round_t round;
      track = new();
      for (int n = 0; n < (RING_BLOCKS + FIRST_BLOCK) * BLOCK_LEN; n++) begin
        track.dfe[0].gps_samples.push_back('0);
        track.dfe[0].glo_samples.push_back('0);
      end
      round = '{default: 0, phases_done: NUM_PHASE};
      track.rounds.push_back(round);
      track.rounds.push_back(round);
      clock = 0;
      foreach (tic_period[s]) tic_period[s] = 0;
    endfunction

    static function longint ring_block(longint b);
      return FIRST_BLOCK + b % RING_BLOCKS;
    endfunction

    // Arm through the host words from a code position in chips and a carrier phase in cycles at
    // band sample 0, with the rate channel owned by the loops
    function bit arm(int unsigned s, band_e band, int unsigned prn, int fdma, real chips, real cycles,
                     real carr_hz, real code_hz, real rate, int unsigned len, int unsigned profile);
      int unsigned length = lmk_model_code::length(band);
      real         whole = $floor(chips);
      real         cycle_floor = $floor(cycles);
      longint      position = longint'(whole);
      ctx_param_t  param = '0;
      ctx_ctrl_t   ctrl = '0;
      ctx_code_t   code = '0;
      ctx_rates_t  rates = '0;
      ctx_carr_t   carr = '0;

      param.band = band;
      param.prn = PRN_W'(prn);
      param.fdma = FDMA_W'(fdma);
      param.rate_hw = 1'b1;
      param.start_block = BLOCK_W'(FIRST_BLOCK);
      param.profile = PROFILE_W'(profile);
      ctrl.chip = CHIP_W'(position % length);
      ctrl.ms_in_bit = MS_W'((position / length) % MS_IN_BIT);
      ctrl.int_len = LEN_W'(len);
      ctrl.dump_cnt = LEN_W'(len);
      ctrl.spacing = SPACING_W'(4);
      ctrl.wipe = band == BAND_GLO;
      ctrl.profile = PROFILE_W'(profile);
      code.epoch = EPOCH_W'(position / length);
      code.frac = FRAC_W'(longint'((chips - whole) * 4294967296.0));
      rates.carr_rate = FRAC_W'(longint'($floor(carr_hz / rate * 4294967296.0 + 0.5)));
      rates.code_rate = FRAC_W'(longint'($floor(code_hz / rate * 4294967296.0 + 0.5)));
      carr.cycles = CYC_W'(longint'(cycle_floor));
      carr.frac = FRAC_W'(longint'((cycles - cycle_floor) * 4294967296.0));

      track.write_word(s, CTX_PARAM, 64'(param));
      track.write_word(s, CTX_CTRL, 64'(ctrl));
      track.write_word(s, CTX_CODE, 64'(code));
      track.write_word(s, CTX_RATES, 64'(rates));
      track.write_word(s, CTX_CARR, 64'(carr));
      return track.arm(s, clock);
    endfunction

    function void set_tic(int unsigned s, longint unsigned period, longint unsigned offset);
      tic_period[s] = period;
      tic_offset[s] = offset;
    endfunction

    // Band samples 64b to 64b+63 of a band
    function void load(band_e band, longint b, input iq_t samples[BLOCK_LEN]);
      longint       base = ring_block(b) * BLOCK_LEN;
      lmk_model_dfe front = track.dfe[0];
      for (int k = 0; k < BLOCK_LEN; k++) begin
        if (band == BAND_GPS) front.gps_samples[base + k] = samples[k];
        else front.glo_samples[base + k] = samples[k];
      end
    endfunction

    function void next_round();
      clock++;
    endfunction

    // The scheduler's checks of a loop commit, and the commit into the slot's shadow channel
    function bit take_rate(rate_commit_t c);
      lmk_model_slot slot = track.slots[c.slot];
      if (!track.hw_commit_ok(slot, 1'b1, 4'(c.generation))) return 0;
      track.commit_rate(c.slot, c.rate_a, c.rate_b, clock);
      // Only the parity and the newest commit count, so the two oldest go
      while (slot.rate_commits.size() > 2) begin
        void'(slot.rate_commits.pop_front());
        void'(slot.rate_commits.pop_front());
      end
      return 1;
    endfunction

    function void take_mode(int unsigned s, ctx_mode_t m);
      track.commit_mode(s, m, clock);
    endfunction

    function int unsigned late(int unsigned s);
      return track.slots[s].late_count;
    endfunction

    function bit [31:0] last_raised(int unsigned s);
      return track.slots[s].last_raised;
    endfunction

    // One block of a slot, with the dumps in the loops' form and the latches in band samples
    function void run(int unsigned s, longint b, ref dump_t dumps[$], ref latch_rec_t latches[$]);
      lmk_model_slot   slot = track.slots[s];
      longint          m = ring_block(b);
      int unsigned     d = slot.decimation();
      longint          shift = (b - m) * longint'(BLOCK_LEN) * longint'(d);  // run less model input sample
      int unsigned     ended_len = slot.int_len;           // a block holds at most one epoch
      longint unsigned first = b * BLOCK_LEN;

      if (slot.state == SLOT_RUNNING && m == FIRST_BLOCK) slot.next_block = FIRST_BLOCK;

      // TIC OF THE BLOCK
      track.tics.delete();
      if (tic_period[s] != 0) begin
        longint unsigned n = first + (tic_offset[s] + tic_period[s] - first % tic_period[s]) % tic_period[s];
        if (n < first + BLOCK_LEN) track.add_tic((m * BLOCK_LEN + (n - first)) * d, 16'h0, 2'b01);
      end

      // SLOT PROCESSING
      track.rounds[0].start = clock;
      track.rounds[1].start = clock;
      track.rounds[1].glo_block = m;
      track.rounds[1].gps_block = m;
      track.rounds[1].gps_valid = 1'b1;
      track.process_slot(s, 1, 0, clock);

      while (track.expect_slot[s].size() > 0) begin
        lmk_model_rec rec = track.expect_slot[s].pop_front();
        if (rec.kind == REC_DUMP) dumps.push_back(to_dump(slot, rec, ended_len, shift));
      end
      while (track.expect_meas[s].size() > 0) begin
        lmk_model_rec rec = track.expect_meas[s].pop_front();
        latch_rec_t l;
        l.sample = (longint'(rec.sample_time) + shift) / d;
        l.epoch = rec.word[0];
        l.chip = rec.word[1][9:0];
        l.ms_in_bit = rec.word[1][20:16];
        l.frac = rec.word[2];
        l.carr = {rec.word[3], rec.word[4]};
        latches.push_back(l);
      end

      // The model's own loops and bit synchronization answer every dump too. Their commits are
      // never handed to the slots here, and are dropped with the traces.
      track.hw_queue.delete();
      track.loop.trace.delete();
      track.outcomes.delete();
    endfunction

    // The dump as the loops take it. The settings are those after the dump's updates.
    function dump_t to_dump(lmk_model_slot slot, lmk_model_rec rec, int unsigned ended_len, longint shift);
      ctx_param_t param = slot.word[CTX_PARAM];
      dump_t      d = '0;
      d.valid = 1'b1;
      d.kind = DUMP_KIND_DUMP;
      d.slot = SLOT_W'(slot.index);
      d.generation = rec.flags[DUMP_F_GEN_LO +: GEN_W];
      d.band = band_e'(rec.flags[DUMP_F_BAND]);
      d.sample_time = TIME_W'(longint'(rec.sample_time) + shift);
      d.epoch = rec.epoch;
      d.int_len = LEN_W'(ended_len);
      d.profile = rec.flags[DUMP_F_PROFILE_LO +: PROFILE_W];
      d.rate_applied = rec.flags[DUMP_F_RATE_APPLIED];
      d.mode_applied = rec.flags[DUMP_F_MODE_APPLIED];
      d.carr_rate = rec.rates[31:0];
      d.code_rate = rec.rates[63:32];
      d.flags.first = rec.flags[DUMP_F_FIRST];
      d.flags.invalid = rec.flags[DUMP_F_INVALID];
      d.flags.short_int = rec.flags[DUMP_F_SHORT];
      d.flags.partial_valid = rec.flags[DUMP_F_PARTIAL];
      d.setting.rate_hw = param.rate_hw;
      d.setting.mode_hw = param.mode_hw;
      d.setting.fdma = param.fdma;
      d.setting.ms_in_bit = MS_W'(slot.ms_in_bit);
      d.setting.int_len = LEN_W'(slot.int_len);
      d.setting.spacing = SPACING_W'(slot.spacing);
      d.setting.partial = LEN_W'(slot.partial);
      d.setting.wipe = slot.wipe;
      d.setting.profile = PROFILE_W'(slot.profile);
      d.total.e_i = rec.word[0];
      d.total.e_q = rec.word[1];
      d.total.p_i = rec.word[2];
      d.total.p_q = rec.word[3];
      d.total.l_i = rec.word[4];
      d.total.l_q = rec.word[5];
      d.partial.e_i = rec.word[6];
      d.partial.e_q = rec.word[7];
      d.partial.p_i = rec.word[8];
      d.partial.p_q = rec.word[9];
      d.partial.l_i = rec.word[10];
      d.partial.l_q = rec.word[11];
      return d;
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
