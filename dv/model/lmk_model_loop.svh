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
  longint    a;
  bit [31:0] c0;
  longint    r0;                   // signed
  longint    pp_i;
  longint    pp_q;
  longint    ep;
  longint    k;
  longint    s1;
  longint    s2;
  longint    pi;
  longint    pq;
  bit        phase_lock;
  bit        power_lock;
  bit        lost;
  bit        lost_sticky;
  int unsigned timer;
  int unsigned cn0;
  longint    dp;
  longint    df;
  longint    dd;
  int unsigned refused;
} lmk_loop_state_t;

// One processed dump, for the tests
typedef struct {
  int unsigned     slot;
  bit [31:0]       epoch;
  longint unsigned cycle;          // the dump's phase end
  lmk_loop_stage_e stage;          // after the dump
  bit              committed;
  bit [31:0]       carr_rate;
  bit [31:0]       code_rate;
  bit [31:0]       target;
  longint          step;
  longint          eu;
  longint          df;
  longint          dd;
  int unsigned     cn0;
  bit              phase_lock;
  bit              power_lock;
  bit              lost;
  int unsigned     timer;
  longint          k;
} lmk_loop_trace_t;

class lmk_model_loop;

  lmk_loop_profile_t profile[8];
  lmk_loop_state_t   state[NUM_SLOT];
  lmk_loop_trace_t   trace[$];
  int unsigned       lock_lost_pulses;
  int unsigned       refused_commits;

  static const longint ATAN[16] = '{131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326,
                                    163, 81, 41, 20, 10, 5};
  static const longint LT[20] = '{2551, 2295, 2145, 2039, 1957, 1889, 1833, 1783, 1740, 1701, 1666,
                                  1633, 1604, 1577, 1551, 1527, 1505, 1484, 1464, 1445};
  static const longint AID_GLO[14] = '{351582270, 351458561, 351334938, 351211403, 351087954,
                                       350964592, 350841317, 350718128, 350595026, 350472010,
                                       350349081, 350226238, 350103480, 349980809};
  static const longint AID_GPS = 713968589;

  function new();
    foreach (profile[p]) profile[p] = '{default: 0, pll_k: '{0, 0, 0}, fll_k: '{0, 0}};
    foreach (state[s]) clear(s, 0);
  endfunction

  function void clear(int s, bit [3:0] gen);
    bit lost_sticky = state[s].lost_sticky;
    int unsigned refused = state[s].refused;
    state[s].stage = LOOP_EMPTY;
    state[s].gen = gen;
    state[s].band = 0;
    state[s].f = 0;
    state[s].a = 0;
    state[s].c0 = 0;
    state[s].r0 = 0;
    state[s].pp_i = 0;
    state[s].pp_q = 0;
    state[s].ep = 0;
    state[s].k = 0;
    state[s].s1 = 0;
    state[s].s2 = 0;
    state[s].pi = 0;
    state[s].pq = 0;
    state[s].phase_lock = 0;
    state[s].power_lock = 0;
    state[s].lost = 0;
    state[s].timer = 0;
    state[s].cn0 = 0;
    state[s].dp = 0;
    state[s].df = 0;
    state[s].dd = 0;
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
    return AID_GLO[fdma + 7];
  endfunction

  // DUMP
  // Returns 1 with the commit fields filled when the dump ends in a rate commit
  function bit take(lmk_model_dump_t dump, output ctx_rate_a_t rate_a, output ctx_rate_b_t rate_b);
    int s = dump.slot;
    int unsigned d = 4'(dump.generation - state[s].gen);
    bit init;
    bit cloned;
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
    longint rc;
    longint code;
    longint pi_now;
    longint pq_now;
    int b = dump.band;
    lmk_loop_profile_t prof = profile[dump.profile];
    lmk_loop_trace_t entry;

    rate_a = '0;
    rate_b = '0;

    // ACCEPTANCE
    if (state[s].stage != LOOP_EMPTY && d >= 8) return 0;
    init = state[s].stage == LOOP_EMPTY || d != 0 || state[s].stage == LOOP_CLONED;
    cloned = d == 0 && state[s].stage == LOOP_CLONED;
    if (dump.status) begin
      clear(s, dump.generation);
      return 0;
    end
    if (dump.invalid) begin
      state[s].stage = LOOP_PRIME;
      state[s].gen = dump.generation;
      state[s].band = dump.band;
      return 0;
    end

    // SPLIT-BIT COMBINING
    for (int c = 0; c < 6; c++) begin
      if (dump.partial_valid) begin
        first[c] = dump.part[c];
        second[c] = longint'(dump.total[c]) - longint'(dump.part[c]);
      end else begin
        first[c] = dump.total[c];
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

    // PLL DISCRIMINATOR
    vector(pn_i, pn_q, ep, unused);
    pi_now = (pn_i * pn_i) <<< (2 * shp);
    pq_now = (pn_q * pn_q) <<< (2 * shp);

    if (init) begin
      if (!cloned) begin
        state[s].f = longint'($signed(dump.carr_rate)) <<< (16 + b);
        state[s].a = 0;
      end
      state[s].gen = dump.generation;
      state[s].band = dump.band;
      state[s].c0 = dump.code_rate;
      state[s].r0 = longint'($signed(dump.carr_rate));
      state[s].pp_i = pn_i;
      state[s].pp_q = pn_q;
      state[s].ep = ep;
      state[s].k = 0;
      state[s].s2 = 0;
      step = ep >>> 4;
      state[s].s1 = dump.rate_hw ? step : 0;
      state[s].pi = pi_now;
      state[s].pq = pq_now;
      state[s].phase_lock = 0;
      state[s].power_lock = 0;
      state[s].lost = 0;
      state[s].timer = 0;
      state[s].stage = LOOP_PRIME;
      rc = sat(state[s].f >>> (16 + b), 32);
      code = longint'(state[s].c0) + ((aid(dump.band, dump.fdma) * (rc - state[s].r0)) >>> 40);
    end else begin
      bit prime = state[s].stage == LOOP_PRIME;

      // AMBIGUITY COUNT
      if (!prime && prof.ctrl[2] && dump.int_len >= 4) begin
        longint da = ep - state[s].ep + 16 * state[s].s2;
        state[s].k = sat(state[s].k - ((da + (longint'(1) <<< 18)) >>> 19), 6);
      end else state[s].k = 0;
      eu = state[s].k * (longint'(1) <<< 19) + ep;

      // FLL DISCRIMINATOR
      begin
        longint cross_product = state[s].pp_i * pn_q - state[s].pp_q * pn_i;
        longint dot_product = state[s].pp_i * pn_i + state[s].pp_q * pn_q;
        longint angle;
        vector(dot_product >>> 15, cross_product >>> 15, angle, unused);
        df = angle + 16 * state[s].s2;
      end

      // DLL DISCRIMINATOR
      if (en[0] == 0 && en[1] == 0 && en[2] == 0 && en[3] == 0) dd = 0;
      else begin
        longint me;
        longint ml;
        longint theta;
        vector(en[0], en[1], unused, me);
        vector(en[2], en[3], unused, ml);
        vector(me, ml, theta, unused);
        dd = -rotate_y(19898, 0, 2 * theta - (longint'(1) <<< 18));
      end

      // FILTERS
      if (!prime && dump.rate_hw) begin
        longint k1 = prof.pll_k[0];
        longint k2 = prof.pll_k[1];
        longint k3 = prof.pll_k[2];
        longint f1 = prof.fll_k[0];
        longint f2 = prof.fll_k[1];
        longint t3 = (prof.ctrl[1:0] == 2'd3) ? (k3 * eu) >>> 16 : 0;
        longint g2 = prof.ctrl[3] ? (f2 * df) >>> 16 : 0;
        longint g1 = prof.ctrl[3] ? (f1 * df) >>> 16 : 0;
        state[s].a = sat(state[s].a + t3 + g2, 50);
        state[s].f = sat(state[s].f + ((k2 * eu) >>> 16) + g1 + state[s].a, 50);
        step = sat((k1 * eu) >>> 28, 16);
      end else if (!prime) begin
        step = 0;
      end
      rc = sat(state[s].f >>> (16 + b), 32);
      code = longint'(state[s].c0) + ((aid(dump.band, dump.fdma) * (rc - state[s].r0)) >>> 40) +
             ((longint'(prof.dll_k) * dd) >>> (24 + b));

      // LOCK AND C/N0
      state[s].pi = state[s].pi + ((pi_now - state[s].pi) >>> 4);
      state[s].pq = state[s].pq + ((pq_now - state[s].pq) >>> 4);
      begin
        longint signal = state[s].pi - state[s].pq;
        if (signal <= 0 || state[s].pq == 0) state[s].cn0 = 0;
        else begin
          longint l = log_domain(signal) - log_domain(state[s].pq) - 256 + LT[dump.int_len - 1];
          longint c = (3083 * l) >>> 10;
          state[s].cn0 = (c < 0) ? 0 : (c > 65535) ? 65535 : int'(c);
        end
      end
      state[s].phase_lock = state[s].pi > 4 * state[s].pq;
      state[s].power_lock = state[s].cn0 >= prof.lock_threshold;
      if (state[s].phase_lock && state[s].power_lock) begin
        state[s].timer = 0;
        state[s].lost = 0;
      end else begin
        state[s].timer = (state[s].timer + dump.int_len > 65535) ? 65535 : state[s].timer + dump.int_len;
        if (prof.loss_time != 0 && state[s].timer >= prof.loss_time && !state[s].lost) begin
          state[s].lost = 1;
          state[s].lost_sticky = 1;
          lock_lost_pulses++;
        end
      end
      state[s].dp = eu;
      state[s].df = df;
      state[s].dd = dd;
      state[s].stage = LOOP_TRACK;

      // After every dump
      state[s].pp_i = pn_i;
      state[s].pp_q = pn_q;
      state[s].ep = ep;
      state[s].s2 = state[s].s1;
      state[s].s1 = dump.rate_hw ? step : 0;
    end

    if (code < 0) code = 0;
    if (code > 64'hFFFF_FFFF) code = 64'hFFFF_FFFF;
    rate_a.carr_rate = 32'(rc);
    rate_a.code_rate = 32'(code);
    rate_b.target = dump.epoch + 32'(dump.set_int_len);
    rate_b.carr_step = 16'(step);
    rate_b.code_step = 16'sd0;

    entry.slot = s;
    entry.epoch = dump.epoch;
    entry.cycle = dump.cycle;
    entry.timer = state[s].timer;
    entry.k = state[s].k;
    entry.stage = state[s].stage;
    entry.committed = dump.rate_hw;
    entry.carr_rate = rate_a.carr_rate;
    entry.code_rate = rate_a.code_rate;
    entry.target = rate_b.target;
    entry.step = step;
    entry.eu = state[s].dp;
    entry.df = state[s].df;
    entry.dd = state[s].dd;
    entry.cn0 = state[s].cn0;
    entry.phase_lock = state[s].phase_lock;
    entry.power_lock = state[s].power_lock;
    entry.lost = state[s].lost;
    trace.push_back(entry);
    return dump.rate_hw;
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
      7: return 32'(state[s].refused);
      default: return 32'h0;
    endcase
  endfunction

endclass
