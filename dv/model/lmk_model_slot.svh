typedef struct {
  longint unsigned cycle;
  bit [63:0]       hi_lo;     // rate: {code_rate, carr_rate}
  ctx_rate_b_t     rate_b;
  ctx_mode_t       mode;
} lmk_model_commit_t;

typedef struct {
  longint unsigned sample;    // T
  bit [15:0]       number;
  bit [1:0]        source;    // bit 0 periodic, bit 1 requested
} lmk_model_tic_t;

// A dump or status record as the loops and bit synchronization see it on the dump bus
typedef struct {
  bit              status;
  int unsigned     slot;
  bit [3:0]        generation;
  bit              band;
  bit [31:0]       epoch;
  bit [47:0]       sample_time;
  int unsigned     int_len;          // of the integration that ended
  int unsigned     profile;
  bit              first;
  bit              invalid;
  bit              short_int;
  bit              partial_valid;
  bit [31:0]       carr_rate;
  bit [31:0]       code_rate;
  int              total[6];
  int              part[6];
  bit              rate_hw;          // setting fields from here on
  bit              mode_hw;
  int              fdma;
  int unsigned     ms_in_bit;
  int unsigned     set_int_len;
  int unsigned     spacing;
  bit              wipe;
  longint unsigned cycle;
} lmk_model_dump_t;

class lmk_model_slot;

  int unsigned     index;
  slot_state_e     state;
  bit [GEN_W-1:0]  generation;

  // HOST WORDS
  bit [63:0]       word[CTX_WORDS];

  // PARAMETERS OF THE RUN
  band_e           band;
  int unsigned     prn;
  int unsigned     antenna;
  longint          start_block;        // absolute
  bit              rate_hw;
  bit              mode_hw;

  // NCO STATE
  bit [63:0]       carr;
  bit [31:0]       carr_rate;
  bit [31:0]       code_rate;
  bit [31:0]       epoch;
  int unsigned     chip;
  bit [31:0]       frac;
  bit [31:0]       last_raised;

  // COUNTERS AND MODE
  int unsigned     ms_in_bit;
  int unsigned     dump_cnt;
  int unsigned     part_cnt;
  int unsigned     int_len;
  int unsigned     spacing;
  int unsigned     partial;
  bit              wipe;
  int unsigned     profile;
  bit              started;
  bit              first;
  bit              invalid;
  bit              rate_applied;
  bit              mode_applied;
  longint          next_block;

  // ACCUMULATORS
  int              total[6];
  int              part[6];
  bit              part_valid;

  // SHADOW CHANNELS
  lmk_model_commit_t rate_commits[$];  // accepted since the last arm
  lmk_model_commit_t mode_commits[$];
  longint unsigned applied_change[2];  // earliest cycle the engine can have stored a new applied number
  bit              applied_before[2];

  // STICKY STATUS
  int unsigned     late_count;
  bit              rate_late;
  bit              mode_late;
  bit              start_missed;
  bit              resync;
  longint unsigned running_since;
  longint unsigned stop_cycle;
  longint          disable_cycle = -1;   // response cycle of a disable not yet acted on

  // SAMPLE BOOKKEEPING
  longint          samples_seen[$];    // band sample index of every correlated sample, when recording

  bit              record_samples;

  static int       rot_cos[32];        // carrier rotator, filled by the track
  static int       rot_sin[32];

  function new(int unsigned index);
    this.index = index;
    state = SLOT_IDLE;
    generation = 0;
    foreach (word[w]) word[w] = 0;
    applied_change = '{0, 0};
    applied_before = '{0, 0};
  endfunction

  function int unsigned code_length();
    return lmk_model_code::length(band);
  endfunction

  function int unsigned decimation();
    return (band == BAND_GPS) ? 4 : 2;
  endfunction

  function bit [MS_W-1:0] ms_current();
    if (last_raised != epoch) return (ms_in_bit + MS_IN_BIT - 1) % MS_IN_BIT;
    return ms_in_bit;
  endfunction

  // SAMPLE PROCESSING
  // Runs the samples from first on up to the next one that raises an epoch or is in stops, and
  // returns that sample, or BLOCK_LEN.
  function int run_quiet(lmk_model_dfe front, longint unsigned block_start, int first,
                         bit [BLOCK_LEN-1:0] stops);
    for (int k = first; k < BLOCK_LEN; k++) begin
      if ($signed(epoch - last_raised) > 0 || stops[k]) return k;
      step(front, block_start + k);
    end
    return BLOCK_LEN;
  endfunction

  function void step(lmk_model_dfe front, longint unsigned n);
    if (started) correlate(front.sample(band, n));
    if (started && record_samples) samples_seen.push_back(n);
    carr += sext_rate(carr_rate);
    code_add(longint'(code_rate));
  endfunction

  function void correlate(iq_t s);
    int k = int'(carr[31:27]);
    int si = int'(s.i);
    int sq = int'(s.q);
    int ri = si * rot_cos[k] + sq * rot_sin[k];
    int rq = sq * rot_cos[k] - si * rot_sin[k];
    int unsigned length = code_length();
    longint unsigned offset = (spacing == 0 ? 8 : spacing) * (longint'(1) << 29);
    int unsigned early = (chip + int'((longint'(frac) + offset) >> 32)) % length;
    int unsigned late_chip = (longint'(frac) >= offset) ? chip : (chip + length - 1) % length;
    int sign[3];
    if (band == BAND_GLO && wipe && ms_current() >= 10) begin
      ri = -ri;
      rq = -rq;
    end
    sign[0] = lmk_model_code::chip(band, prn, early) ? -1 : 1;
    sign[1] = lmk_model_code::chip(band, prn, chip) ? -1 : 1;
    sign[2] = lmk_model_code::chip(band, prn, late_chip) ? -1 : 1;
    for (int t = 0; t < 3; t++) begin
      total[2 * t] += sign[t] * ri;
      total[2 * t + 1] += sign[t] * rq;
    end
  endfunction

  // CODE PHASE ARITHMETIC
  function void code_add(longint step);
    longint value = longint'(frac) + step;
    int unsigned length = code_length();
    while (value >= (longint'(1) << 32)) begin
      value -= longint'(1) << 32;
      if (chip == length - 1) begin
        chip = 0;
        epoch++;
      end else chip++;
    end
    while (value < 0) begin
      value += longint'(1) << 32;
      if (chip == 0) begin
        chip = length - 1;
        epoch--;
      end else chip--;
    end
    frac = value[31:0];
  endfunction

  // Chips and epochs over a long advance, with one division instead of a loop
  function void code_advance(longint unsigned samples);
    longint unsigned total_frac = longint'(frac) + longint'(code_rate) * samples;
    longint unsigned chips = total_frac >> 32;
    longint unsigned position = chip + chips;
    int unsigned length = code_length();
    frac = total_frac[31:0];
    epoch += 32'(position / length);
    chip = int'(position % length);
  endfunction

  function bit [63:0] sext_rate(bit [31:0] rate);
    return {{32{rate[31]}}, rate};
  endfunction

  // ARM
  function void load_words();
    ctx_param_t param = word[CTX_PARAM];
    ctx_ctrl_t  ctrl = word[CTX_CTRL];
    ctx_code_t  code = word[CTX_CODE];
    ctx_rates_t rates = word[CTX_RATES];
    band = param.band;
    prn = param.prn;
    antenna = param.antenna;
    rate_hw = param.rate_hw;
    mode_hw = param.mode_hw;
    carr = word[CTX_CARR];
    carr_rate = rates.carr_rate;
    code_rate = rates.code_rate;
    epoch = code.epoch;
    frac = code.frac;
    chip = ctrl.chip;
    ms_in_bit = ctrl.ms_in_bit;
    int_len = ctrl.int_len;
    spacing = ctrl.spacing;
    partial = ctrl.partial;
    wipe = ctrl.wipe;
    profile = ctrl.profile;
    dump_cnt = ctrl.dump_cnt;
    part_cnt = ctrl.part_cnt;
  endfunction

  function bit params_valid();
    ctx_param_t param = word[CTX_PARAM];
    ctx_ctrl_t  ctrl = word[CTX_CTRL];
    int unsigned length = (param.band == BAND_GPS) ? GPS_CODE_LEN : GLO_CODE_LEN;
    if (param.band == BAND_GPS && (param.prn < GPS_PRN_MIN || param.prn > GPS_PRN_MAX)) return 0;
    if (ctrl.int_len < 1 || ctrl.int_len > INT_LEN_MAX) return 0;
    if (ctrl.partial >= ctrl.int_len) return 0;
    if (ctrl.ms_in_bit > 19) return 0;
    if (ctrl.chip >= length) return 0;
    return 1;
  endfunction

  // Absolute block from a 16-bit index, nearest to a reference
  static function longint unwrap_block(bit [15:0] value, longint near);
    bit [15:0] delta = value - near[15:0];
    return near + longint'($signed(delta));
  endfunction

  // RECORDS
  function bit [15:0] slot_flags();
    bit [15:0] flags = 0;
    flags[DUMP_F_GEN_LO +: GEN_W] = generation;
    flags[DUMP_F_BAND] = band;
    return flags;
  endfunction

  function lmk_model_rec status_record(status_code_e code, longint block, longint unsigned cycle);
    lmk_model_rec rec = new(REC_STATUS, index);
    rec.flags = slot_flags();
    rec.sample_time = 48'(block * BLOCK_LEN * decimation());
    rec.aux = 16'(code);
    rec.word[0] = epoch;
    rec.cycle = cycle;
    return rec;
  endfunction

endclass
