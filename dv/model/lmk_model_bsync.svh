typedef enum int {
  BSYNC_NONE    = 0,
  BSYNC_WANTED  = 1,
  BSYNC_ISSUED  = 2,
  BSYNC_DONE    = 3,
  BSYNC_REFUSED = 4
} lmk_bsync_commit_e;

typedef struct {
  bit          auto_align;
  int unsigned int_len;
  int unsigned profile;
  int unsigned gps_threshold;
  int unsigned gps_margin;
  int unsigned glo_threshold;
  int unsigned glo_margin;
  int unsigned mark_errors;
} lmk_bsync_cfg_t;

typedef struct {
  bit          valid;
  int unsigned stage;              // 1 searching, 2 meander edge found, 3 synchronized
  lmk_bsync_commit_e commit;
  bit [3:0]    gen;
  bit          band;

  // previous used dump
  bit [31:0]   epoch;
  bit [47:0]   sample_time;
  bit          wipe;
  bit          piece;              // a 1 ms piece
  bit          sign;

  // search
  int unsigned h[20];
  int unsigned best;
  int unsigned best_count;
  int unsigned second_count;
  int unsigned edge_position;      // b
  int unsigned meander;            // k
  int unsigned residue;            // r

  // symbols
  bit          good;
  int          sum[2];             // GPS in [0], GLONASS halves in [0] and [1]
  bit [31:0]   bit_epoch;
  bit [47:0]   bit_time;
  int unsigned scale;
  bit          scale_set;
  bit [29:0]   window;
  int unsigned fill;

  // time-mark registers, kept across restarts
  bit [31:0]   mark_epoch;
  int unsigned marks;
  bit          mark_polarity;
  int unsigned mark_errors;

  // open batch
  int          batch[$];
  bit [31:0]   batch_epoch;
  bit [47:0]   batch_time;
  bit          batch_mark;
  bit          batch_polarity;
  int unsigned batch_mark_index;
} lmk_bsync_state_t;

class lmk_model_bsync;

  lmk_bsync_cfg_t   cfg;
  lmk_bsync_state_t state[NUM_SLOT];
  int unsigned      sync_pulses;
  longint unsigned  busy_phase = '1;   // round and phase of the commit in flight
  lmk_model_rec     expect_sym[NUM_SLOT][$];
  bit [31:0]        sync_epoch[NUM_SLOT];  // epoch of the dump that declared sync, per slot

  static const bit [29:0] MARK = 30'b111110001101110101000010010110;

  function new();
    cfg.auto_align = 0;
    cfg.int_len = 20;
    cfg.profile = 0;
    cfg.gps_threshold = 0;
    cfg.gps_margin = 0;
    cfg.glo_threshold = 0;
    cfg.glo_margin = 0;
    cfg.mark_errors = 0;
    foreach (state[s]) begin
      state[s].valid = 0;
      state[s].commit = BSYNC_NONE;
      state[s].marks = 0;
      state[s].mark_epoch = 0;
      state[s].mark_polarity = 0;
      state[s].mark_errors = 0;
    end
  endfunction

  function void restart(int s, bit [3:0] gen, bit band);
    lmk_bsync_state_t fresh;
    fresh = state[s];
    fresh.valid = 1;
    fresh.stage = 1;
    fresh.commit = BSYNC_NONE;
    fresh.gen = gen;
    fresh.band = band;
    fresh.epoch = 0;
    fresh.sample_time = 0;
    fresh.wipe = 0;
    fresh.piece = 0;
    fresh.sign = 0;
    foreach (fresh.h[p]) fresh.h[p] = 0;
    fresh.best = 0;
    fresh.best_count = 0;
    fresh.second_count = 0;
    fresh.edge_position = 0;
    fresh.meander = 0;
    fresh.residue = 0;
    fresh.good = 0;
    fresh.sum = '{0, 0};
    fresh.bit_epoch = 0;
    fresh.bit_time = 0;
    fresh.scale = 0;
    fresh.scale_set = 0;
    fresh.window = 0;
    fresh.fill = 0;
    fresh.batch.delete();
    fresh.batch_mark = 0;
    fresh.batch_polarity = 0;
    fresh.batch_mark_index = 0;
    state[s] = fresh;
  endfunction

  static function int unsigned lead(int value);
    longint magnitude = value < 0 ? -longint'(value) : value;
    int unsigned index = 0;
    for (int i = 0; i < 33; i++) if (magnitude[i]) index = i;
    return index;
  endfunction

  static function int soft_value(int value, int unsigned exponent);
    int shifted = (exponent >= 5) ? value >>> (exponent - 5) : value;
    if (shifted > 127) return 127;
    if (shifted < -127) return -127;
    return shifted;
  endfunction

  // Best and second counts after an increment to v at position p
  function void rank(int s, int unsigned p, int unsigned v);
    if (p == state[s].best) state[s].best_count = v;
    else if (v > state[s].best_count) begin
      state[s].second_count = state[s].best_count;
      state[s].best = p;
      state[s].best_count = v;
    end else if (v > state[s].second_count) state[s].second_count = v;
  endfunction

  function void send(int s, longint unsigned cycle);
    lmk_model_rec rec;
    if (state[s].batch.size() == 0) return;
    rec = new(REC_SYMBOLS, 8'(s));
    rec.flags[DUMP_F_GEN_LO +: GEN_W] = state[s].gen;
    rec.flags[DUMP_F_BAND] = state[s].band;
    rec.sample_time = state[s].batch_time;
    rec.aux = 16'(state[s].batch.size());
    rec.word[0] = state[s].batch_epoch;
    rec.word[1] = state[s].band ? 32'd10 | (32'd1 << 8) : 32'd20;
    if (state[s].batch_mark)
      rec.word[1] |= (32'd1 << 9) | (32'(state[s].batch_polarity) << 10) |
                     (32'(state[s].batch_mark_index) << 16);
    foreach (state[s].batch[i]) rec.word[2 + i / 4][8 * (i % 4) +: 8] = 8'(state[s].batch[i]);
    rec.cycle = cycle;
    expect_sym[s].push_back(rec);
    state[s].batch.delete();
    state[s].batch_mark = 0;
  endfunction

  // Returns 1 with the mode fields when the dump issues a commit
  function bit take(lmk_model_dump_t dump, longint unsigned phase_id, output ctx_mode_t mode);
    int s = dump.slot;
    bit [31:0] e = dump.epoch;
    int unsigned length = dump.int_len;
    int unsigned m = dump.ms_in_bit;
    int p_sum = dump.total[2];
    bit contiguous;
    bit issue = 0;
    int unsigned position;
    bit wiped;
    bit sign;
    mode = '0;

    // STATUS AND GENERATIONS
    if (dump.status) begin
      if (state[s].valid && state[s].gen == dump.generation) begin
        send(s, dump.cycle);
        state[s].valid = 0;
      end
      return 0;
    end
    if (dump.first) restart(s, dump.generation, dump.band);
    else if (!state[s].valid || state[s].gen != dump.generation) return 0;

    contiguous = state[s].epoch == e - 32'(length);

    // EPOCH WRAP
    // 2^32 is 16 modulo 20, so the bit grid moves by 4 when the count wraps
    if (state[s].stage == 3 && e < state[s].epoch) state[s].residue = (state[s].residue + 4) % 20;

    // SIGN AS SENT
    position = (m + 19) % 20;
    wiped = state[s].band && position >= 10 && (dump.first ? dump.wipe : state[s].wipe);
    sign = p_sum[31] ^ wiped;

    // BIT-EDGE SEARCH
    if (state[s].stage < 3 && length == 1 && !dump.invalid && contiguous && state[s].piece &&
        state[s].sign != sign) begin
      int unsigned p = position;
      if (state[s].h[p] < 65535) state[s].h[p]++;
      if (state[s].band == 0) begin
        rank(s, p, state[s].h[p]);
        if (state[s].best_count >= cfg.gps_threshold &&
            state[s].best_count - state[s].second_count >= cfg.gps_margin)
          declare(s, state[s].best, e, m, dump);
      end else begin
        int unsigned q = p % 10;
        int unsigned folded = state[s].h[q] + state[s].h[q + 10];
        if (folded > 65535) folded = 65535;
        // B and S belong to the meander search and stop when it declares
        if (state[s].stage == 1) rank(s, q, folded);
        if (state[s].stage == 1 && state[s].best_count >= cfg.glo_threshold &&
            state[s].best_count - state[s].second_count >= cfg.glo_margin) begin
          state[s].stage = 2;
          state[s].meander = state[s].best;
        end
        if (state[s].stage == 2 && q == state[s].meander) begin
          int unsigned x = state[s].h[p];
          int unsigned y = state[s].h[(p + 10) % 20];
          int unsigned larger = x > y ? x : y;
          int unsigned gap = x > y ? x - y : y - x;
          if (larger >= cfg.glo_threshold && gap >= cfg.glo_margin && x != y)
            declare(s, x > y ? (p + 10) % 20 : p, e, m, dump);
        end
      end
    end

    // MODE COMMIT
    if (state[s].commit == BSYNC_WANTED && busy_phase != phase_id) begin
      int unsigned offset = (state[s].residue + 20 - e % 20) % 20;
      if (offset < 2) offset += 20;
      mode.target = e + 32'(offset);
      mode.int_len = (cfg.int_len >= 1 && cfg.int_len <= 20) ? cfg.int_len : 20;
      mode.profile = 3'(cfg.profile);
      mode.spacing = 3'(dump.spacing);
      mode.partial = (state[s].band && mode.int_len == 20) ? 5'd10 : 5'd0;
      mode.wipe = state[s].band;
      mode.align = 1;
      mode.ms_in_bit = 0;
      state[s].commit = BSYNC_ISSUED;
      busy_phase = phase_id;
      issue = 1;
    end

    // SYMBOLS
    // The dump that declares sync is cut into symbols as well, because the slot is synchronized
    // from that increment on.
    if (state[s].stage == 3) symbols(s, dump);

    // PREVIOUS DUMP
    state[s].epoch = e;
    state[s].sample_time = dump.sample_time;
    state[s].wipe = dump.wipe;
    state[s].piece = length == 1 && !dump.invalid;
    state[s].sign = sign;
    return issue;
  endfunction

  function void answer(int s, bit accepted);
    if (state[s].commit != BSYNC_ISSUED) return;
    state[s].commit = accepted ? BSYNC_DONE : BSYNC_REFUSED;
  endfunction

  function void declare(int s, int unsigned edge_position, bit [31:0] e, int unsigned m, lmk_model_dump_t dump);
    state[s].stage = 3;
    state[s].edge_position = edge_position;
    state[s].residue = (e % 20 + edge_position + 20 - m) % 20;
    sync_epoch[s] = e;
    sync_pulses++;
    if (cfg.auto_align && dump.mode_hw) state[s].commit = BSYNC_WANTED;
  endfunction

  function void symbols(int s, lmk_model_dump_t dump);
    bit [31:0] e = dump.epoch;
    int unsigned length = dump.int_len;
    int unsigned pe = (e % 20 + 20 - state[s].residue) % 20;
    int unsigned ps = (pe + 40 - length % 20) % 20;
    bit contiguous = state[s].epoch == e - 32'(length);
    bit split = ps == 0 && length == 20 && dump.partial_valid;
    bit broken;
    int p_sum = dump.total[2];
    int part_sum = dump.part[2];

    broken = !contiguous || dump.invalid || length < 1 || length > 20 || ps + length > 20 ||
             (state[s].band && ps < 10 && ps + length > 10 && !split);
    if (broken) begin
      send(s, dump.cycle);
      state[s].good = 0;
      state[s].fill = 0;
      return;
    end
    if (ps == 0) begin
      state[s].good = 1;
      state[s].sum = '{0, 0};
      state[s].bit_epoch = state[s].epoch;
      state[s].bit_time = state[s].sample_time;
    end

    // PIECES
    if (!state[s].band) state[s].sum[0] += p_sum;
    else if (split) begin
      int rest = p_sum - part_sum;
      state[s].sum[0] += part_sum;
      state[s].sum[1] += state[s].wipe ? rest : -rest;
    end else if (ps >= 10) state[s].sum[1] += state[s].wipe ? p_sum : -p_sum;
    else state[s].sum[0] += p_sum;

    // BIT END
    if (pe == 0 && state[s].good) begin
      int count = state[s].band ? 2 : 1;
      int unsigned exponent = state[s].scale_set ? state[s].scale : lead(state[s].sum[0]);
      int unsigned target = lead(state[s].sum[count - 1]);
      if (state[s].batch.size() == 0) begin
        state[s].batch_epoch = state[s].bit_epoch;
        state[s].batch_time = state[s].bit_time;
      end
      for (int i = 0; i < count; i++) state[s].batch.push_back(soft_value(state[s].sum[i], exponent));
      if (!state[s].scale_set) state[s].scale = exponent;
      state[s].scale_set = 1;
      if (target > state[s].scale) state[s].scale++;
      else if (target < state[s].scale) state[s].scale--;

      // TIME MARK
      if (state[s].band) begin
        bit first_bit = state[s].sum[0] >= 0;
        bit second_bit = -state[s].sum[1] >= 0;
        int unsigned errors = 0;
        state[s].window = {state[s].window[27:0], first_bit, second_bit};
        state[s].fill = (state[s].fill + 2 > 30) ? 30 : state[s].fill + 2;
        if (state[s].fill == 30) begin
          errors = $countones(state[s].window ^ MARK);
          if (errors <= cfg.mark_errors || 30 - errors <= cfg.mark_errors) begin
            bit inverted = errors > cfg.mark_errors;
            sync_pulses++;
            state[s].fill = 0;
            state[s].mark_epoch = e;
            if (state[s].marks < 65535) state[s].marks++;
            state[s].mark_polarity = inverted;
            state[s].mark_errors = inverted ? 30 - errors : errors;
            state[s].batch_mark = 1;
            state[s].batch_polarity = inverted;
            state[s].batch_mark_index = state[s].batch.size() - 1;
          end
        end
      end
      if (state[s].batch.size() >= 32) send(s, dump.cycle);
    end
  endfunction

  // SLOT WINDOW WORDS
  function bit [31:0] word(int s, int w);
    bit [31:0] value = 0;
    case (w)
      0: begin
        value[1:0] = state[s].valid ? 2'(state[s].stage) : 2'd0;
        value[6:4] = 3'(state[s].commit);
        value[8] = state[s].band;
        value[15:12] = state[s].gen;
        value[20:16] = 5'(state[s].edge_position);
        value[27:24] = 4'(state[s].meander);
      end
      1: value = {16'(state[s].second_count), 16'(state[s].best_count)};
      2: value = state[s].mark_epoch;
      3: value = {3'h0, 5'(state[s].mark_errors), 7'h0, state[s].mark_polarity, 16'(state[s].marks)};
      default: value = 0;
    endcase
    return value;
  endfunction

endclass
