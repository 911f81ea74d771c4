// SNAPSHOT

class lmk_model_snap;

  localparam longint unsigned GLO_CHANNEL_WORD = 120_795_955;

  static int        cos_table[32];
  static int        sin_table[32];
  static bit        tables_built;

  // Memory as the search sees it. Words never written by a capture are unknown.
  bit [63:0]        memory[lmk_cfg_pkg::SNAP_WORDS];
  bit               known[lmk_cfg_pkg::SNAP_WORDS];

  // LAST CAPTURE
  int unsigned      antenna;
  band_e            band;
  int               fdma;
  int unsigned      length;
  bit               half;
  longint           first_block;         // B0
  longint unsigned  first_band_sample;   // n_first
  longint unsigned  start_sample;
  bit [31:0]        phase;
  bit [31:0]        inc;
  int               sum_i[$];            // resampler sums, before the requantizer
  int               sum_q[$];
  bit [1:0]         code_i[$];
  bit [1:0]         code_q[$];

  function new();
    build_tables();
    foreach (known[w]) known[w] = 0;
  endfunction

  static function void build_tables();
    if (tables_built) return;
    for (int j = 0; j < 32; j++) begin
      cos_table[j] = round_away(6.0 * $cos(2.0 * 3.14159265358979323846 * j / 32.0));
      sin_table[j] = round_away(6.0 * $sin(2.0 * 3.14159265358979323846 * j / 32.0));
    end
    tables_built = 1;
  endfunction

  static function int round_away(real value);
    if (value >= 0) return $rtoi(value + 0.5);
    return -$rtoi(-value + 0.5);
  endfunction

  static function bit [31:0] resampler_word(band_e band, bit half);
    if (band == BAND_GPS) return half ? 32'd438_945_658 : 32'd878_750_309;
    return half ? 32'd219_472_829 : 32'd439_375_154;
  endfunction

  static function bit [31:0] mixer_word(band_e band, int fdma);
    if (band == BAND_GPS) return 0;
    return 32'(longint'(fdma) * GLO_CHANNEL_WORD);
  endfunction

  static function int decimation(band_e band);
    return (band == BAND_GPS) ? 4 : 2;
  endfunction

  // Band samples that a capture of the given length needs from B0 on, with a block of margin
  static function longint unsigned band_samples_needed(band_e band, bit half, int unsigned length);
    bit [31:0] step = resampler_word(band, half);
    return longint'((real'(length) + 2.0) * 4294967296.0 / real'(step)) + 2 * BLOCK_LEN;
  endfunction

  // Absolute block B0 for a start in the given cycle. The buses show in every round the block that
  // was newest at its first cycle.
  static function longint first_block_of(lmk_model_track track, band_e band, longint unsigned cycle);
    longint newest = -1;
    foreach (track.rounds[r]) begin
      if (track.rounds[r].start >= cycle) break;
      newest = track.newest(band, track.rounds[r].start);
    end
    return newest + 2;
  endfunction

  // One capture from band samples of the digital front end model
  function void capture(lmk_model_dfe dfe, int unsigned antenna, band_e band, int fdma,
                        int unsigned length, bit half, longint first_block);
    bit [31:0] mix = mixer_word(band, fdma);
    longint unsigned start_n = longint'(first_block) * BLOCK_LEN;
    longint unsigned n;
    longint level = 0;
    int si;
    int sq;
    int count = 0;

    this.antenna = antenna;
    this.band = band;
    this.fdma = fdma;
    this.length = length;
    this.half = half;
    this.first_block = first_block;
    inc = resampler_word(band, half);
    sum_i.delete();
    sum_q.delete();
    code_i.delete();
    code_q.delete();

    // First opening band sample
    n = start_n;
    while (32'(n * inc) >= inc) n++;
    first_band_sample = n;
    start_sample = n * decimation(band);
    phase = 32'(n * inc);

    // Accumulate and dump
    si = 0;
    sq = 0;
    while (sum_i.size() < length) begin
      iq_t sample;
      bit [31:0] mu;
      int j;
      int x;
      int y;
      if (n >= dfe.count(band)) begin
        $error("snapshot model: band sample %0d not yet produced", n);
        return;
      end
      if (n > first_band_sample && 32'(n * inc) < inc) begin
        sum_i.push_back(si);
        sum_q.push_back(sq);
        si = 0;
        sq = 0;
        if (sum_i.size() == length) break;
      end
      sample = dfe.sample(band, n);
      mu = 32'((n - start_n) * mix);
      j = int'(mu[31:27]);
      x = int'(sample.i);
      y = int'(sample.q);
      si += x * cos_table[j] + y * sin_table[j];
      sq += y * cos_table[j] - x * sin_table[j];
      n++;
    end

    // Requantizer
    foreach (sum_i[k]) begin
      code_i.push_back(requantize(sum_i[k], level));
      code_q.push_back(requantize(sum_q[k], level));
      level = level - level / 16 + abs(sum_i[k]) + abs(sum_q[k]);
    end

    // Memory words
    for (int w = 0; w < (length + 15) / 16; w++) begin
      bit [63:0] word = '0;
      for (int k = 0; k < 16; k++) begin
        int index = 16 * w + k;
        if (index < length) word[4 * k +: 4] = {code_q[index], code_i[index]};
      end
      memory[w] = word;
      known[w] = 1;
    end
  endfunction

  static function int abs(int value);
    return value < 0 ? -value : value;
  endfunction

  static function bit [1:0] requantize(int value, longint level);
    bit sign = value < 0;
    bit big = 32 * longint'(abs(value)) >= level + level / 4;
    return {sign, sign ^ big};
  endfunction

  // Code of snapshot sample k in memory
  function bit [3:0] nibble(int unsigned k);
    return memory[k / 16][4 * (k % 16) +: 4];
  endfunction

endclass

// SEARCH

typedef struct {
  bit [31:0]      power;
  bit [15:0]      lag;
  bit [15:0]      bin;          // beta, 16-bit signed
} lmk_model_cell_t;

typedef struct {
  band_e           band;
  int unsigned     prn;
  int unsigned     lag_first;
  int unsigned     lag_count;
  bit [15:0]       bin_first;
  int unsigned     bin_count;
  bit [31:0]       bin_spacing;
  int unsigned     coherent;
  int unsigned     noncoherent;
} lmk_model_search_cfg_t;

class lmk_model_search;

  lmk_model_cell_t peak[lmk_cfg_pkg::ACQ_PEAKS];
  bit [31:0]       noise_sum;
  bit [31:0]       noise_count;
  int unsigned     passes;
  longint unsigned pass_samples;     // K

  static function int unsigned code_length(band_e band);
    return (band == BAND_GPS) ? GPS_CODE_LEN : GLO_CODE_LEN;
  endfunction

  // Start checks, apart from the busy flags
  static function bit accepted(lmk_model_search_cfg_t cfg, band_e snap_band, bit snap_half,
                               int unsigned snap_length);
    longint unsigned samples = 2 * code_length(cfg.band) * cfg.coherent * cfg.noncoherent;
    if (cfg.coherent < 1 || cfg.coherent > 10) return 0;
    if (cfg.noncoherent == 0 || cfg.lag_count == 0 || cfg.bin_count == 0) return 0;
    if (cfg.band != snap_band) return 0;
    if ((snap_band == BAND_GPS) == snap_half) return 0;
    if (samples > snap_length) return 0;
    return 1;
  endfunction

  // Levels of a 2-bit code: 00 +1, 01 +3, 10 -3, 11 -1
  static function int level(bit [1:0] code);
    return 2 * int'($signed(code)) + 1;
  endfunction

  function void insert(bit [31:0] power, bit [15:0] lag, bit [15:0] bin);
    for (int e = 0; e < lmk_cfg_pkg::ACQ_PEAKS; e++) begin
      if (peak[e].power < power) begin
        for (int m = lmk_cfg_pkg::ACQ_PEAKS - 1; m > e; m--) peak[m] = peak[m - 1];
        peak[e].power = power;
        peak[e].lag = lag;
        peak[e].bin = bin;
        return;
      end
    end
  endfunction

  function void run(lmk_model_snap snap, lmk_model_search_cfg_t cfg);
    int unsigned length = code_length(cfg.band);
    int unsigned period = 2 * length * cfg.coherent;
    int          x_i[];
    int          x_q[];
    int          replica[];
    int          sample_i[];
    int          sample_q[];
    longint      noise = 0;

    pass_samples = longint'(period) * cfg.noncoherent;
    passes = cfg.lag_count * cfg.bin_count;
    foreach (peak[e]) peak[e] = '{power: 0, lag: 0, bin: 0};
    noise_count = 32'(128 * cfg.lag_count * cfg.bin_count);
    x_i = new[pass_samples];
    x_q = new[pass_samples];
    sample_i = new[pass_samples];
    sample_q = new[pass_samples];
    for (int k = 0; k < pass_samples; k++) begin
      bit [3:0] code = snap.nibble(k);
      if (!snap.known[k / 16]) $error("search model: snapshot word %0d was never written", k / 16);
      sample_i[k] = level(code[1:0]);
      sample_q[k] = level(code[3:2]);
    end

    for (int g = 0; g < cfg.lag_count; g++) begin
      int unsigned group = cfg.lag_first + g;
      int unsigned first_lag = 128 * group;

      // Signs of chip floor(m / 2) for m from the group's first lag on
      replica = new[pass_samples + 128];
      foreach (replica[m])
        replica[m] = lmk_model_code::chip(cfg.band, cfg.prn, ((first_lag + m) / 2) % length) ? -1 : 1;

      for (int b = 0; b < cfg.bin_count; b++) begin
        bit [15:0] beta = cfg.bin_first + 16'(b);
        bit [31:0] rate = 32'(longint'($signed(beta)) * longint'(cfg.bin_spacing));
        bit [31:0] theta = 0;
        for (int k = 0; k < pass_samples; k++) begin
          int j = int'(theta[31:27]);
          x_i[k] = sample_i[k] * lmk_model_snap::cos_table[j] + sample_q[k] * lmk_model_snap::sin_table[j];
          x_q[k] = sample_q[k] * lmk_model_snap::cos_table[j] - sample_i[k] * lmk_model_snap::sin_table[j];
          theta += rate;
        end
        for (int l = 0; l < 128; l++) begin
          longint total = 0;
          for (int p = 0; p < cfg.noncoherent; p++) begin
            longint sum_a = 0;
            longint sum_b = 0;
            int first = p * period;
            for (int k = first; k < first + period; k++) begin
              sum_a += replica[l + k] * x_i[k];
              sum_b += replica[l + k] * x_q[k];
            end
            total += (sum_a * sum_a + sum_b * sum_b) / 256;
            if (total > 64'hFFFF_FFFF) total = 64'hFFFF_FFFF;
          end
          insert(32'(total), 16'(first_lag + l), beta);
          noise += total / 16;
          if (noise > 64'hFFFF_FFFF) noise = 64'hFFFF_FFFF;
        end
      end
    end
    noise_sum = 32'(noise);
  endfunction

  // ACQ record of the search
  function lmk_model_rec record(band_e band, int unsigned prn, int fdma, longint unsigned start_sample);
    lmk_model_rec rec = new(REC_ACQ, REC_NO_SLOT);
    rec.flags = '0;
    rec.flags[DUMP_F_BAND] = band;
    rec.sample_time = start_sample[47:0];
    rec.aux = (band == BAND_GPS) ? 16'(prn) : 16'(fdma);
    for (int e = 0; e < lmk_cfg_pkg::ACQ_PEAKS; e++) begin
      rec.word[2 * e] = peak[e].power;
      rec.word[2 * e + 1] = {peak[e].bin, peak[e].lag};
    end
    rec.word[8] = noise_sum;
    rec.word[9] = noise_count;
    return rec;
  endfunction

endclass

// CLONE

typedef enum int {
  CLONE_IDLE,
  CLONE_WAITING,
  CLONE_DONE,
  CLONE_ABORTED,
  CLONE_REJECTED
} lmk_model_clone_e;

typedef struct {
  int unsigned     source;
  int unsigned     target;
  int unsigned     antenna;
  bit [31:0]       code_offset;    // 2^-16 chip
  bit [31:0]       carr_offset;    // 2^-32 cycle
  bit [31:0]       freq_offset;    // 2^-32 cycle per sample
  int unsigned     int_len;
  int unsigned     profile;
  longint unsigned cycle;          // BVALID of the start write
} lmk_model_clone_req_t;

// Source state as written back after one block
typedef struct {
  longint          block;          // last block processed
  longint unsigned phase_start;
  bit              repeated;       // store of a bus block that the slot had already processed
  bit              pending;        // the written-back code word holds an epoch not yet raised
  bit              behind;
  bit [63:0]       carr;
  bit [31:0]       carr_rate;
  bit [31:0]       code_rate;
  bit [31:0]       epoch;
  int unsigned     chip;
  bit [31:0]       frac;
  int unsigned     ms_in_bit;
} lmk_model_writeback_t;

class lmk_model_clone extends lmk_model_track;

  // Cycles from the start of the phase that serves a block to the latest write-back of its state
  localparam int unsigned WRITEBACK_SPAN = PHASE_CYCLES + LOAD_CYCLE;

  lmk_model_clone_req_t request;
  lmk_model_clone_e     outcome = CLONE_IDLE;
  lmk_model_writeback_t last_writeback[NUM_SLOT];
  bit                   have_writeback[NUM_SLOT];

  // What the last clone saw, for the tests
  int unsigned          deferred_crossing;   // write-backs passed over because the advance crossed
  int unsigned          deferred_pending;    // write-backs passed over because of a pending epoch
  bit                   ambiguous;           // the start fell inside a write-back window
  longint               capture_block = -1;  // block whose write-back was captured
  longint unsigned      capture_phase;
  bit                   capture_repeated;    // captured from the store of a repeated bus block
  longint unsigned      outcome_cycle;
  bit                   target_behind;

  function new();
    super.new();
    foreach (have_writeback[s]) have_writeback[s] = 0;
  endfunction

  function bit busy();
    return outcome == CLONE_WAITING;
  endfunction

  // START
  // Outcome right after the start: waiting, rejected or aborted. A start while busy is ignored.
  function lmk_model_clone_e start_clone(lmk_model_clone_req_t req);
    lmk_model_slot source;
    lmk_model_slot target;
    int offset = int'($signed(req.code_offset));
    advance(req.cycle);
    if (busy()) return CLONE_WAITING;
    request = req;
    deferred_crossing = 0;
    deferred_pending = 0;
    ambiguous = 0;
    capture_block = -1;
    capture_repeated = 0;
    target_behind = 0;
    outcome_cycle = req.cycle;
    if (req.source >= NUM_SLOT || req.target >= NUM_SLOT || req.source == req.target ||
        req.int_len < 1 || req.int_len > INT_LEN_MAX || offset < -65536 || offset > 65536) begin
      outcome = CLONE_REJECTED;
      return outcome;
    end
    source = slots[req.source];
    target = slots[req.target];
    if (target.state == SLOT_ARMED || target.state == SLOT_RUNNING) begin
      outcome = CLONE_REJECTED;
      return outcome;
    end
    if (source.state != SLOT_RUNNING) begin
      outcome = CLONE_ABORTED;
      return outcome;
    end
    outcome = CLONE_WAITING;

    // The model may already have run the source's next block, at its load
    if (have_writeback[req.source] && last_writeback[req.source].phase_start + WRITEBACK_SPAN > req.cycle)
      consider(last_writeback[req.source]);
    return outcome;
  endfunction

  // SOURCE WRITE-BACK
  // Every store with write set is a write-back, a processed, started or skipped block as well as a
  // bus block that the slot has already processed, whose store carries the words as loaded.
  function lmk_model_writeback_t writeback_of(lmk_model_slot slot, longint unsigned phase_start, bit repeated);
    lmk_model_writeback_t wb;
    wb.block = slot.next_block - 1;
    wb.phase_start = phase_start;
    wb.repeated = repeated;
    wb.pending = $signed(slot.epoch - slot.last_raised) > 0;
    wb.behind = $signed(slot.epoch - slot.last_raised) < 0;
    wb.carr = slot.carr;
    wb.carr_rate = slot.carr_rate;
    wb.code_rate = slot.code_rate;
    wb.epoch = slot.epoch;
    wb.chip = slot.chip;
    wb.frac = slot.frac;
    wb.ms_in_bit = slot.ms_in_bit;
    return wb;
  endfunction

  function void write_back(lmk_model_slot slot, longint unsigned phase_start, bit repeated);
    lmk_model_writeback_t wb = writeback_of(slot, phase_start, repeated);
    last_writeback[slot.index] = wb;
    have_writeback[slot.index] = 1;
    if (busy() && slot.index == request.source) consider(wb);
  endfunction

  virtual function void run_block(lmk_model_slot slot, int r, longint block, longint skipped,
                                  longint unsigned phase_start);
    super.run_block(slot, r, block, skipped, phase_start);
    write_back(slot, phase_start, 1'b0);
  endfunction

  function void consider(lmk_model_writeback_t wb);
    lmk_model_slot source = slots[request.source];
    longint position = (longint'(wb.chip) <<< 32) + longint'(wb.frac);
    if (wb.phase_start + WRITEBACK_SPAN <= request.cycle) return;
    if (wb.phase_start <= request.cycle) ambiguous = 1;

    if (wb.pending) begin
      deferred_pending++;
      return;
    end
    if (position + BLOCK_LEN * longint'(wb.code_rate) >= (longint'(source.code_length()) <<< 32)) begin
      deferred_crossing++;
      return;
    end
    capture(wb);
  endfunction

  // TARGET WORDS
  function void capture(lmk_model_writeback_t wb);
    lmk_model_slot source = slots[request.source];
    lmk_model_slot target = slots[request.target];
    ctx_param_t param = source.word[CTX_PARAM];
    ctx_ctrl_t  ctrl = '0;
    ctx_code_t  code;
    ctx_rates_t rates;
    longint     length = longint'(source.code_length()) <<< 32;
    longint     position;
    bit [31:0]  epoch = wb.epoch;
    bit [63:0]  carr;

    // Code and carrier one block ahead, with the offsets
    position = (longint'(wb.chip) <<< 32) + longint'(wb.frac) + BLOCK_LEN * longint'(wb.code_rate)
               + longint'($signed(request.code_offset)) * 65536;
    if (position < 0) begin
      position += length;
      epoch--;
    end else if (position >= length) begin
      position -= length;
      epoch++;
    end
    target_behind = $signed(epoch - wb.epoch) < 0;
    carr = wb.carr + source.sext_rate(wb.carr_rate) * BLOCK_LEN + source.sext_rate(request.carr_offset);

    param.reserved = '0;
    param.antenna = 2'(request.antenna);
    param.profile = 3'(request.profile);
    param.start_block = 16'(wb.block + 2);
    rates.carr_rate = wb.carr_rate + request.freq_offset;
    rates.code_rate = wb.code_rate;
    code.epoch = epoch;
    code.frac = position[31:0];
    ctrl.next_block = 16'(wb.block + 2);
    ctrl.chip = 10'(position >>> 32);
    ctrl.ms_in_bit = 5'((int'(wb.ms_in_bit) + int'($signed(epoch - wb.epoch)) - int'(wb.behind)
                         + 2 * MS_IN_BIT) % MS_IN_BIT);
    ctrl.int_len = 5'(request.int_len);
    ctrl.spacing = 3'(source.spacing);
    ctrl.wipe = source.wipe;
    ctrl.profile = 3'(request.profile);
    ctrl.first = 1'b1;

    target.word[CTX_PARAM] = param;
    target.word[CTX_CARR] = carr;
    target.word[CTX_RATES] = rates;
    target.word[CTX_CODE] = code;
    target.word[CTX_CTRL] = ctrl;
    target.word[CTX_RATE_A] = '0;
    target.word[CTX_RATE_B] = '0;
    target.word[CTX_MODE] = '0;

    // Armed as by an ARM, for the block after the captured state
    target.load_words();
    target.start_block = wb.block + 2;
    target.generation++;
    target.rate_commits.delete();
    target.mode_commits.delete();
    target.state = SLOT_ARMED;
    target.total = '{0, 0, 0, 0, 0, 0};
    target.part = '{0, 0, 0, 0, 0, 0};
    target.part_valid = 0;
    target.disable_cycle = -1;

    capture_block = wb.block;
    capture_phase = wb.phase_start;
    capture_repeated = wb.repeated;
    outcome_cycle = wb.phase_start + WRITEBACK_SPAN;
    outcome = CLONE_DONE;
  endfunction

  // REPEATED BLOCK AND SOURCE STOPS BEFORE THE CAPTURE
  // A GPS bus repeats its block in every second round, and the store of a running slot that meets
  // a block it has already processed is a write-back too.
  virtual function void process_slot(int s, int r, int p, longint unsigned load);
    lmk_model_slot slot = slots[s];
    longint block = (slot.band == BAND_GLO) ? rounds[r].glo_block : rounds[r].gps_block;
    bit repeated = slot.state == SLOT_RUNNING && block >= 0 && block < slot.next_block;
    super.process_slot(s, r, p, load);
    if (repeated && slot.state == SLOT_RUNNING) write_back(slot, rounds[r].start + p * PHASE_CYCLES, 1'b1);
    if (busy() && s == request.source && slots[s].state != SLOT_RUNNING) begin
      outcome = CLONE_ABORTED;
      outcome_cycle = load;
    end
  endfunction

endclass
