typedef enum int {
  LOOP_EMPTY  = 0,
  LOOP_CLONED = 1,
  LOOP_PRIME  = 2,
  LOOP_TRACK  = 3
} lmk_loop_stage_e;

typedef struct {
  bit [31:0] ctrl;                 // LOOP_CTRL: order in 1:0, ambiguity 2, FLL 3
  bit [31:0] pll_k[3];
  bit [31:0] fll_k[2];
  bit [31:0] dll_k;
  bit [15:0] lock_threshold;
  bit [15:0] loss_time;
} lmk_loop_profile_t;

typedef struct {
  lmk_loop_stage_e stage;
  bit [3:0]  gen;
  bit        band;
  longint    f;                    // 50 bits signed
  longint    a;                    // 50 bits signed, per ms
  bit [31:0] c0;
  longint    r0;                   // signed
  longint    pp_i;
  longint    pp_q;
  longint    ep;
  longint    k;
  longint    s1;
  longint    s2;
  longint    pd;                   // half power of the prompt's change
  longint    pc;                   // 57 bits signed
  longint    ap;                   // product of consecutive prompt magnitudes
  longint    av;                   // half square of their change
  bit        hs;                   // PC > 2 PD after the last update
  longint    pm;                   // prompt magnitude of the last dump
  longint    ph;                   // phase-lock value, 2^-20 cycle
  longint    g;                    // power-lock value, 2^-8 dB from the threshold
  int unsigned ps;                 // prompt shift of the last dump
  int unsigned nl;                 // 0 when the next dump has no pair
  int unsigned v;
  bit [4:0]  el;
  longint    w;                    // 32 bits signed
  longint    rc;                   // 33 bits
  bit        phase_lock;
  bit        power_lock;
  bit        lost;
  bit        lost_sticky;
  bit        pulled_in;            // H, the FLL has handed the carrier to the PLL
  int unsigned timer;
  int unsigned cn0;
  longint    dp;
  longint    df;
  longint    dd;
  int unsigned refused;
  longint    la;                   // aid added to the last commit
  bit        af;                   // the last commit carried aid
  bit        st;                   // stale flag
} lmk_loop_state_t;

// One processed queue entry, for the tests
typedef struct {
  int unsigned     slot;
  bit [31:0]       epoch;
  longint unsigned cycle;          // the dump's phase end
  longint unsigned written;        // state write-back in the model's timing
  lmk_loop_stage_e stage;          // after the dump
  bit              committed;
  bit [31:0]       carr_rate;
  bit [31:0]       code_rate;
  bit [31:0]       target;
  longint          step;
  longint          code_step;
  longint          eu;
  longint          df;
  longint          dd;
  int unsigned     cn0;
  bit              phase_lock;
  bit              power_lock;
  bit              lost;
  bit              pulled_in;
  int unsigned     timer;
  longint          k;
  int unsigned     length;         // actual length n
} lmk_loop_trace_t;

class lmk_model_loop;

  lmk_loop_profile_t profile[8];
  lmk_loop_state_t   state[NUM_SLOT];
  lmk_loop_trace_t   trace[$];
  lmk_model_aid      aiding;
  lmk_aid_trace_t    aid_entry;
  int unsigned       lock_lost_pulses;
  int unsigned       refused_commits;
  int unsigned       clone_events;
  longint unsigned   written;        // write-back cycle of the entry being served, set by the caller

  static const longint ATAN[16] = '{131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326,
                                    163, 81, 41, 20, 10, 5};
  static const longint LT[20] = '{2551, 2295, 2145, 2039, 1957, 1889, 1833, 1783, 1740, 1701, 1666,
                                  1633, 1604, 1577, 1551, 1527, 1505, 1484, 1464, 1445};
  // Channels -8 to +7 of the 4-bit field
  static const longint AID_GLO[16] = '{351706067, 351582270, 351458561, 351334938, 351211403, 351087954,
                                       350964592, 350841317, 350718128, 350595026, 350472010,
                                       350349081, 350226238, 350103480, 349980809, 349858224};
  static const longint AID_GPS = 713968589;

  function new();
    foreach (profile[p]) profile[p] = '{default: 0, pll_k: '{0, 0, 0}, fll_k: '{0, 0}};
    aiding = new();
    foreach (state[s]) begin
      state[s].lost_sticky = 0;
      state[s].refused = 0;
      clear(s, 0);
    end
  endfunction

  // Sticky LOST and the refused count belong to the window, not to the loop state
  function void clear(int s, bit [3:0] gen);
    bit lost_sticky = state[s].lost_sticky;
    int unsigned refused = state[s].refused;
    state[s] = '{default: 0, stage: LOOP_EMPTY};
    state[s].gen = gen;
    state[s].lost_sticky = lost_sticky;
    state[s].refused = refused;
  endfunction

  // ARITHMETIC
  static function longint sat(longint value, int bits);
    longint high = (longint'(1) <<< (bits - 1)) - 1;
    longint low = -(longint'(1) <<< (bits - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  static function longint wrap(longint value, int bits);
    longint m = value & ((longint'(1) <<< bits) - 1);
    if (m >= (longint'(1) <<< (bits - 1))) m -= longint'(1) <<< bits;
    return m;
  endfunction

  static function void vector(longint x0, longint y0, output longint angle, output longint magnitude);
    longint x = x0;
    longint y = y0;
    longint z = 0;
    if (x0 == 0 && y0 == 0) begin
      angle = 0;
      magnitude = 0;
      return;
    end
    if (x0 < 0) begin
      x = -x0;
      y = -y0;
    end
    for (int i = 0; i < 16; i++) begin
      longint xs = x >>> i;
      longint ys = y >>> i;
      if (y >= 0) begin
        x = x + ys;
        y = y - xs;
        z = z + ATAN[i];
      end else begin
        x = x - ys;
        y = y + xs;
        z = z - ATAN[i];
      end
    end
    angle = z;
    magnitude = x;
  endfunction

  static function longint rotate_y(longint x0, longint y0, longint z0);
    longint x = x0;
    longint y = y0;
    longint z = z0;
    for (int i = 0; i < 16; i++) begin
      longint xs = x >>> i;
      longint ys = y >>> i;
      if (z >= 0) begin
        x = x - ys;
        y = y + xs;
        z = z - ATAN[i];
      end else begin
        x = x + ys;
        y = y - xs;
        z = z + ATAN[i];
      end
    end
    return y;
  endfunction

  static function int bit_length(longint value);
    int n = 0;
    while (value > 0) begin
      n++;
      value = value >> 1;
    end
    return n;
  endfunction

  static function longint magnitude_of(longint value);
    return value < 0 ? -value : value;
  endfunction

  static function longint log_domain(longint x);
    int p = bit_length(x) - 1;
    longint m = (p >= 8) ? (x >> (p - 8)) & 255 : (x << (8 - p)) & 255;
    return 256 * p + m;
  endfunction

  static function longint aid(bit band, int fdma);
    if (band == 1'b0) return AID_GPS;
    return AID_GLO[(fdma + 8) & 15];
  endfunction

  static function longint length_term(int unsigned n);
    return (n >= 1 && n <= 20) ? LT[n - 1] : LT[0];
  endfunction

  // AIDING
  // The aid of a committing dump, and the integrator change where aiding starts or ends
  function longint aid_change(lmk_model_dump_t dump, output bit fresh);
    int s = dump.slot;
    int b = dump.band;
    longint value;
    longint q;
    longint unsigned read = written;
    if (aiding.track != null && written > aiding.track.loop_dump_cycles) read = written - aiding.track.loop_dump_cycles;
    aiding.extrapolate(s, dump.sample_time, dump.set_int_len, read, fresh, value, q);
    aid_entry = '{default: 0};
    aid_entry.slot = s;
    aid_entry.epoch = dump.epoch;
    aid_entry.read = read;
    aid_entry.fresh = fresh;
    aid_entry.aid = value;
    aid_entry.q = q;
    aid_entry.af_before = state[s].af;
    aid_entry.st_before = state[s].st;
    aid_entry.f_before = state[s].f;
    if (fresh && !state[s].af) state[s].f = sat(state[s].f - (value <<< (16 + b)), 50);
    if (!fresh && state[s].af) state[s].f = sat(state[s].f + (state[s].la <<< (16 + b)), 50);
    aid_entry.f_after = state[s].f;
    return value;
  endfunction

  // LA, AF and ST after the dump, and the stale pulse when ST rises
  function void aid_after(lmk_model_dump_t dump, bit fresh, longint value);
    int s = dump.slot;
    bit stale = aiding.enable[s] && !fresh && (state[s].af || state[s].st);
    aid_entry.stale_rise = stale && !state[s].st;
    aid_entry.f_end = state[s].f;
    if (aid_entry.stale_rise) aiding.stale_rises++;
    state[s].st = stale;
    state[s].la = value;
    state[s].af = fresh;
    aiding.trace.push_back(aid_entry);
  endfunction

  // CLONE EVENT
  function void clone(int source, int target, bit [3:0] gen, bit [31:0] freq_offset);
    lmk_loop_state_t from = state[source];
    clone_events++;
    clear(target, gen);
    state[target].band = from.band;
    state[target].f = sat(from.f + (longint'($signed(freq_offset)) <<< (16 + from.band)), 50);
    state[target].a = from.a;
    state[target].stage = (from.stage == LOOP_EMPTY) ? LOOP_EMPTY : LOOP_CLONED;
    state[target].la = from.la;
    state[target].af = from.af;
    aiding.clone(source, target);
  endfunction

  // LOCK DETECTORS AND C/N0
  // Weights and phase threshold by actual length. A length of 0 takes the row of 1 ms, as LT does.
  static function int unsigned phase_weight(int unsigned n);
    if (n >= 8) return 0;
    if (n >= 4) return 2;
    if (n >= 2) return 3;
    return 4;
  endfunction

  static function int unsigned power_weight(int unsigned n);
    if (n >= 8) return 1;
    if (n >= 4) return 2;
    if (n >= 2) return 3;
    return 4;
  endfunction

  static function longint phase_threshold(int unsigned n);
    return (n >= 4) ? 65536 : 98304;
  endfunction

  static function longint clamp(longint value, longint low, longint high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  // The initializing dump
  function void restart_detectors(int s, longint mp);
    state[s].pc = 0;
    state[s].pd = 0;
    state[s].ap = 0;
    state[s].av = 0;
    state[s].v = 0;
    state[s].hs = 0;
    state[s].cn0 = 0;
    state[s].ph = longint'(1) <<< 17;
    state[s].g = -1;
    state[s].pm = mp;
    state[s].phase_lock = 0;
    state[s].power_lock = 0;
    state[s].timer = 0;
    state[s].nl = 0;
  endfunction

  // Weight 2^-w of a pair from the count V of pairs before it, w = floor(log2(V + 1)) up to 5
  static function int unsigned averaging_shift(int unsigned v);
    int unsigned w = 0;
    while (w < 5 && v + 1 >= (2 << w)) w++;
    return w;
  endfunction

  // A dump with a pair: the four averages, HS, C/N0 and the power-lock value from the new averages
  function void update_pair(int s, lmk_loop_profile_t prof, int unsigned n, longint x_c, longint x_d,
                            longint x_a, longint x_v);
    int unsigned v_before = state[s].v;
    int unsigned weight = averaging_shift(v_before);
    longint sa;
    longint l_a;
    longint l_c;
    longint l;
    longint y;
    longint divisor;
    longint g;
    bit valid_a;
    bit valid_c;
    bit amplitude;
    state[s].pc = state[s].pc + ((x_c - state[s].pc) >>> weight);
    state[s].pd = state[s].pd + ((x_d - state[s].pd) >>> weight);
    state[s].ap = state[s].ap + ((x_a - state[s].ap) >>> weight);
    state[s].av = state[s].av + ((x_v - state[s].av) >>> weight);
    state[s].v = (v_before < 31) ? v_before + 1 : 31;
    state[s].hs = state[s].pc > 2 * state[s].pd;

    // C/N0, the amplitude estimator from C/N0 T of 4 on
    sa = state[s].ap - state[s].av - (state[s].av >> 1);
    valid_a = sa > 0 && state[s].av > 0;
    l_a = valid_a ? log_domain(sa) - log_domain(state[s].av) - 256 : 0;
    valid_c = state[s].pc > 0 && state[s].pd > 0;
    l_c = valid_c ? log_domain(state[s].pc) - log_domain(state[s].pd) : 0;
    amplitude = valid_a && l_a >= 512;
    l = amplitude ? l_a : l_c;
    if (amplitude || valid_c) state[s].cn0 = int'(clamp((3083 * (l + length_term(n))) >>> 10, 0, 65535));
    else state[s].cn0 = 0;

    // Power-lock value, this dump's own C/N0 against the threshold
    if (v_before >= 2) begin
      if (amplitude) begin
        y = x_a - (state[s].av <<< 2) + (state[s].av >> 2);
        divisor = state[s].av;
      end else begin
        y = x_c;
        divisor = state[s].pd;
      end
      if (y > 0 && divisor != 0) begin
        longint r = log_domain(y) - log_domain(divisor) - (amplitude ? 256 : 0);
        longint c = (3083 * (r + length_term(n))) >>> 10;
        g = clamp(c - longint'(prof.lock_threshold), -2048, 1024);
      end else g = -2048;
      state[s].g = state[s].g + ((g - state[s].g) >>> power_weight(n));
    end
  endfunction

  // Lock flags, the loss timer and H, after every dump but the initializing one
  function void update_lock(int s, lmk_loop_profile_t prof, int unsigned n, int unsigned v_before, longint u);
    bit locked_before = state[s].phase_lock && state[s].power_lock;
    state[s].ph = state[s].ph + ((u - state[s].ph) >>> phase_weight(n));
    state[s].power_lock = state[s].g >= 0;
    state[s].phase_lock = state[s].ph < phase_threshold(n) && state[s].power_lock;
    if (state[s].phase_lock && state[s].power_lock) begin
      state[s].timer = 0;
      state[s].lost = 0;
      if (locked_before && v_before >= 4) state[s].pulled_in = 1;
      return;
    end
    state[s].timer = (state[s].timer + n > 65535) ? 65535 : state[s].timer + n;
    if (prof.loss_time != 0 && state[s].timer >= prof.loss_time && !state[s].lost) begin
      state[s].lost = 1;
      state[s].lost_sticky = 1;
      lock_lost_pulses++;
    end
    if (state[s].lost) state[s].pulled_in = 0;
  endfunction

  // Phase-lock flags of the slots as their states were last written, which slot_lock_o shows
  function bit [NUM_SLOT-1:0] slot_lock();
    bit [NUM_SLOT-1:0] flags;
    foreach (state[s]) flags[s] = state[s].phase_lock;
    return flags;
  endfunction

  // CODE RATE AND STEP
  // Returns the committed rate and fills the step, after the new W
  function bit [31:0] code_rules(int s, bit band, int fdma, longint rc, longint term, int unsigned set_len,
                                 output longint code_step);
    longint aiding = (aid(band, fdma) * (rc - state[s].r0)) >>> 24;
    longint c = (longint'(state[s].c0) <<< 16) + aiding + term + state[s].w;
    longint rate = c >>> 16;
    longint fraction = c & 16'hFFFF;
    longint m = 10_000 * (1 + band) * longint'(set_len);
    longint p;
    if (rate < 0) begin
      rate = 0;
      fraction = 0;
    end else if (rate > 64'hFFFF_FFFF) begin
      rate = 64'hFFFF_FFFF;
      fraction = 0;
    end
    p = state[s].rc + fraction * m;
    code_step = p >>> 33;
    state[s].rc = p & ((longint'(1) <<< 33) - 1);
    return 32'(rate);
  endfunction

  // QUEUE ENTRY
  // Returns 1 with the commit fields filled when the dump ends in a rate commit
  function bit take(lmk_model_dump_t dump, output ctx_rate_a_t rate_a, output ctx_rate_b_t rate_b);
    int s = dump.slot;
    int unsigned d = 4'(dump.generation - state[s].gen);
    bit init;
    bit cloned;
    bit prime;
    bit track;
    bit commit;
    longint first[6];
    longint second[6];
    longint value[6];
    longint pn_i;
    longint pn_q;
    longint en[4];
    int shp;
    int she;
    longint m;
    longint ep;
    longint unused;
    longint eu;
    longint df = 0;
    longint dd = 0;
    longint step = 0;
    longint code_step = 0;
    longint rc;
    bit [31:0] code = 0;
    longint magnitude;
    longint mp;
    longint x_c = 0;
    longint x_d = 0;
    longint x_a = 0;
    longint x_v = 0;
    bit pair;
    longint cross_product = 0;
    longint dot_product = 0;
    int unsigned n;
    int unsigned v_before = state[s].v;
    int b = dump.band;
    lmk_loop_profile_t prof = profile[dump.profile];
    bit fresh = 0;
    longint aid_value = 0;

    rate_a = '0;
    rate_b = '0;

    // ACCEPTANCE
    if (state[s].stage != LOOP_EMPTY && d >= 8) return 0;
    init = state[s].stage == LOOP_EMPTY || d != 0 || state[s].stage == LOOP_CLONED;
    cloned = d == 0 && state[s].stage == LOOP_CLONED;
    if (dump.status) begin
      clear(s, dump.generation);
      note(dump, 0, 0, 0, 0, 0, dump.int_len);
      return 0;
    end
    if (dump.invalid) begin
      if (init) return 0;
      state[s].stage = LOOP_PRIME;
      state[s].el = dump.epoch[4:0];
      note(dump, 0, 0, 0, 0, 0, dump.int_len);
      return 0;
    end
    prime = !init && state[s].stage == LOOP_PRIME;
    track = !init && state[s].stage == LOOP_TRACK;
    commit = dump.rate_hw && !dump.short_int;

    // ACTUAL LENGTH
    n = dump.int_len;
    if (dump.short_int && !init) begin
      int unsigned passed = 5'(dump.epoch[4:0] - state[s].el);
      if (passed >= 1 && passed < dump.int_len) n = passed;
    end
    state[s].el = dump.epoch[4:0];

    // SPLIT-BIT COMBINING
    for (int c = 0; c < 6; c++) begin
      longint total = wrap(dump.total[c], 28);
      longint part = wrap(dump.part[c], 28);
      if (dump.partial_valid) begin
        first[c] = part;
        second[c] = wrap(total - part, 28);
      end else begin
        first[c] = total;
        second[c] = 0;
      end
    end
    begin
      bit agree = (first[2] < 0) == (second[2] < 0);
      for (int c = 0; c < 6; c++)
        value[c] = wrap(agree ? first[c] + second[c] : first[c] - second[c], 28);
    end

    // NORMALIZATION
    m = magnitude_of(value[2]) | magnitude_of(value[3]);
    shp = bit_length(m) - 15;
    if (shp < 0) shp = 0;
    pn_i = value[2] >>> shp;
    pn_q = value[3] >>> shp;
    m = magnitude_of(value[0]) | magnitude_of(value[1]) | magnitude_of(value[4]) | magnitude_of(value[5]);
    she = bit_length(m) - 15;
    if (she < 0) she = 0;
    en = '{value[0] >>> she, value[1] >>> she, value[4] >>> she, value[5] >>> she};

    // PLL DISCRIMINATOR AND PROMPT MAGNITUDE
    vector(pn_i <<< 2, pn_q <<< 2, ep, magnitude);
    mp = magnitude >>> 3;

    // PAIR VALUES
    // A pair needs a TRACK slot and the same length as its last dump, which the initializing and
    // PRIME dumps leave at 0. The coherent pair takes the sign of dot at 5 ms and more and while HS
    // is set.
    if (!init) begin
      cross_product = state[s].pp_i * pn_q - state[s].pp_q * pn_i;
      dot_product = state[s].pp_i * pn_i + state[s].pp_q * pn_q;
    end
    pair = track && n == state[s].nl;
    if (pair) begin
      longint sign = 1;
      longint change_i;
      longint change_q;
      longint change_a;
      if ((n >= 5 || state[s].hs) && dot_product < 0) sign = -1;
      x_c = (sign * dot_product) <<< (shp + state[s].ps);
      change_i = (pn_i <<< shp) - sign * (state[s].pp_i <<< state[s].ps);
      change_q = (pn_q <<< shp) - sign * (state[s].pp_q <<< state[s].ps);
      x_d = (change_i * change_i + change_q * change_q) >> 1;
      x_a = (mp * state[s].pm) <<< (shp + state[s].ps);
      change_a = (mp <<< shp) - (state[s].pm <<< state[s].ps);
      x_v = (change_a * change_a) >> 1;
    end

    // DLL DISCRIMINATOR
    if (en[0] != 0 || en[1] != 0 || en[2] != 0 || en[3] != 0) begin
      longint m_early;
      longint m_late;
      longint theta;
      vector(en[0] <<< 2, en[1] <<< 2, unused, m_early);
      vector(en[2] <<< 2, en[3] <<< 2, unused, m_late);
      vector(m_early >>> 2, m_late >>> 2, theta, unused);
      dd = -rotate_y(19898, 0, 2 * theta - (longint'(1) <<< 18));
    end

    // INITIALIZING DUMP
    if (init) begin
      if (!cloned) begin
        state[s].f = longint'($signed(dump.carr_rate)) <<< (16 + b);
        state[s].a = 0;
      end
      state[s].gen = dump.generation;
      state[s].band = dump.band;
      state[s].c0 = dump.code_rate;
      state[s].r0 = longint'($signed(dump.carr_rate));
      state[s].k = 0;
      restart_detectors(s, mp);
      state[s].lost = 0;
      state[s].pulled_in = 0;
      state[s].stage = LOOP_PRIME;
      state[s].w = 0;
      state[s].rc = 0;
      step = ep >>> 4;
      if (!cloned) begin
        state[s].la = 0;
        state[s].af = 0;
      end
      if (commit) aid_value = aid_change(dump, fresh);
      rc = sat(sat(state[s].f >>> (16 + b), 32) + aid_value, 32);
      code = code_rules(s, dump.band, dump.fdma, rc, 0, dump.set_int_len, code_step);
      state[s].dp = ep;
      state[s].df = 0;
      state[s].dd = dd;
      state[s].pp_i = pn_i;
      state[s].pp_q = pn_q;
      state[s].ep = ep;
      state[s].s2 = 0;
      state[s].s1 = commit ? step : 0;
    end else begin
      // AMBIGUITY COUNT
      if (track && prof.ctrl[2] && n >= 4) begin
        longint da = ep - state[s].ep + 16 * state[s].s2;
        state[s].k = sat(state[s].k - ((da + (longint'(1) <<< 18)) >>> 19), 6);
      end else state[s].k = 0;
      eu = state[s].k * (longint'(1) <<< 19) + ep;

      // FLL DISCRIMINATOR
      // Four quadrants in a 1 ms pull-in, until the slot is pulled in, on the second wide reading in a row
      begin
        longint angle;
        vector(dot_product >>> 14, cross_product >>> 14, angle, unused);
        if (n == 1 && !state[s].pulled_in && (dot_product >>> 14) < 0 &&
            magnitude_of(angle) >= (longint'(1) <<< 17) && magnitude_of(state[s].df) >= (longint'(1) <<< 17))
          angle = (angle > 0) ? angle - (longint'(1) <<< 19) : angle + (longint'(1) <<< 19);
        df = angle + 16 * state[s].s2;
      end

      // AIDING
      // The integrator takes the aid where aiding starts or ends, before the filter runs
      if (commit) aid_value = aid_change(dump, fresh);

      // FILTERS
      // The PLL and FLL terms wait for the first step and skip a short dump. F, A, W and RC stay
      // put when software owns the rates.
      if (dump.rate_hw) begin
        longint t3 = 0;
        longint g2 = 0;
        longint g1 = 0;
        longint p2 = 0;
        if (track && !dump.short_int) begin
          longint k1 = prof.pll_k[0];
          longint k2 = prof.pll_k[1];
          longint k3 = prof.pll_k[2];
          longint f1 = prof.fll_k[0];
          longint f2 = prof.fll_k[1];
          // At 1 ms the PLL alone holds a pulled-in slot
          bit fll = prof.ctrl[3] && !(n == 1 && state[s].pulled_in);
          t3 = (prof.ctrl[1:0] == 2'd3) ? (k3 * eu) >>> 16 : 0;
          g2 = fll ? (f2 * df) >>> 16 : 0;
          g1 = fll ? (f1 * df) >>> 16 : 0;
          p2 = (k2 * eu) >>> 16;
          step = sat((k1 * eu) >>> 28, 16);
        end
        state[s].a = sat(state[s].a + t3 + g2, 50);
        state[s].f = sat(state[s].f + p2 + g1 + longint'(n) * state[s].a, 50);
      end
      rc = sat(sat(state[s].f >>> (16 + b), 32) + aid_value, 32);
      if (commit) begin
        longint kd = prof.dll_k;
        state[s].w = sat(state[s].w + ((kd * dd) >>> (18 + b)), 32);
        code = code_rules(s, dump.band, dump.fdma, rc, (kd * dd) >>> (8 + b), dump.set_int_len, code_step);
      end

      // LOCK AND C/N0
      // A dump without a pair holds the averages, HS, G and C/N0 and restarts the weight
      if (pair) update_pair(s, prof, n, x_c, x_d, x_a, x_v);
      else state[s].v = 0;
      update_lock(s, prof, n, v_before, magnitude_of(ep));
      state[s].pm = mp;
      state[s].nl = prime ? 0 : n;
      state[s].dp = eu;
      state[s].df = df;
      state[s].dd = dd;
      state[s].stage = LOOP_TRACK;

      state[s].pp_i = pn_i;
      state[s].pp_q = pn_q;
      state[s].ep = ep;
      state[s].s2 = state[s].s1;
      state[s].s1 = commit ? step : 0;
    end

    state[s].ps = shp;
    if (commit) aid_after(dump, fresh, aid_value);

    if (!commit) begin
      step = 0;
      code_step = 0;
    end
    rate_a.carr_rate = 32'(rc);
    rate_a.code_rate = code;
    rate_b.target = dump.epoch + 32'(dump.set_int_len);
    rate_b.carr_step = 16'(step);
    rate_b.code_step = 16'(code_step);
    note(dump, commit, rate_a.carr_rate, rate_a.code_rate, step, code_step, n);
    return commit;
  endfunction

  function void note(lmk_model_dump_t dump, bit committed, bit [31:0] carr_rate, bit [31:0] code_rate,
                     longint step, longint code_step, int unsigned n);
    lmk_loop_trace_t entry;
    int s = dump.slot;
    entry.slot = s;
    entry.epoch = dump.epoch;
    entry.cycle = dump.cycle;
    entry.written = written;
    entry.stage = state[s].stage;
    entry.committed = committed;
    entry.carr_rate = carr_rate;
    entry.code_rate = code_rate;
    entry.target = dump.epoch + 32'(dump.set_int_len);
    entry.step = step;
    entry.code_step = code_step;
    entry.eu = state[s].dp;
    entry.df = state[s].df;
    entry.dd = state[s].dd;
    entry.cn0 = state[s].cn0;
    entry.phase_lock = state[s].phase_lock;
    entry.power_lock = state[s].power_lock;
    entry.lost = state[s].lost;
    entry.pulled_in = state[s].pulled_in;
    entry.timer = state[s].timer;
    entry.k = state[s].k;
    entry.length = n;
    trace.push_back(entry);
  endfunction

  function void refused(int s);
    refused_commits++;
    if (state[s].refused < 255) state[s].refused++;
  endfunction

  // SLOT WINDOW WORDS
  function bit [31:0] word(int s, int w);
    case (w)
      0: return {16'(state[s].timer), 10'h0, 2'(state[s].stage), state[s].lost_sticky, state[s].lost,
                 state[s].power_lock, state[s].phase_lock};
      1: return 32'(state[s].cn0);
      2: return 32'(state[s].dp);
      3: return 32'(state[s].df);
      4: return 32'(state[s].dd);
      5: return 32'(state[s].k);
      6: return aiding.word(s, state[s].af, state[s].st);
      7: return 32'(state[s].refused);
      default: return 32'h0;
    endcase
  endfunction

endclass
