// Reference model and code tables for the correlator engine testbench.
package corr_tb_pkg;

  import lmk_pkg::*;
  import lmk_ctx_pkg::*;

  localparam longint unsigned FRAC_ONE = 64'h1_0000_0000;

  // CODES
  // G2 output taps of GPS PRN 1 to 37
  int gps_tap_a[38] = '{
      0,
      2,
      3,
      4,
      5,
      1,
      2,
      1,
      2,
      3,
      2,
      3,
      5,
      6,
      7,
      8,
      9,
      1,
      2,
      3,
      4,
      5,
      6,
      1,
      4,
      5,
      6,
      7,
      8,
      1,
      2,
      3,
      4,
      5,
      4,
      1,
      2,
      4
  };
  int gps_tap_b[38] = '{
      0,
      6,
      7,
      8,
      9,
      9,
      10,
      8,
      9,
      10,
      3,
      4,
      6,
      7,
      8,
      9,
      10,
      4,
      5,
      6,
      7,
      8,
      9,
      3,
      6,
      7,
      8,
      9,
      10,
      6,
      7,
      8,
      9,
      10,
      10,
      7,
      8,
      10
  };

  bit gps_code[38][GPS_CODE_LEN];
  bit glo_code[GLO_CODE_LEN];

  function automatic void make_codes();
    for (int prn = 1; prn <= 37; prn++) begin
      bit [10:1] g1 = '1;
      bit [10:1] g2 = '1;
      for (int n = 0; n < GPS_CODE_LEN; n++) begin
        bit f1, f2;
        gps_code[prn][n] = g1[10] ^ g2[gps_tap_a[prn]] ^ g2[gps_tap_b[prn]];
        f1 = g1[3] ^ g1[10];
        f2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
        g1 = {g1[9:1], f1};
        g2 = {g2[9:1], f2};
      end
    end
    begin
      bit [9:1] r = '1;
      for (int n = 0; n < GLO_CODE_LEN; n++) begin
        glo_code[n] = r[7];
        r = {r[8:1], r[5] ^ r[9]};
      end
    end
  endfunction

  function automatic bit code_bit(band_e band, int prn, longint chip);
    int len = (band == BAND_GLO) ? GLO_CODE_LEN : GPS_CODE_LEN;
    longint c = chip % len;
    if (c < 0) c += len;
    return (band == BAND_GLO) ? glo_code[c] : gps_code[prn][c];
  endfunction

  function automatic int trig_round(real x);
    real a = (x < 0.0) ? -x : x;
    int  m = $rtoi(a + 0.5);
    return (x < 0.0) ? -m : m;
  endfunction

  // MODEL OUTPUT OF ONE SERVED PHASE
  class corr_result;
    ctx_store_t store;
    dump_t      dumps  [$];
    latch_t     latches[$];
  endclass

  // Engine model written from the tracking path specification.
  class corr_model;
    longint total[NUM_PHASE][6];
    longint part[NUM_PHASE][6];
    bit partial_valid[NUM_PHASE];
    bit ahead[NUM_PHASE];  // epoch count one above the last epoch raised at the store
    int cos_t[32];
    int sin_t[32];

    function new();
      real pi = 3.14159265358979323846;
      for (int k = 0; k < 32; k++) begin
        cos_t[k] = trig_round(6.0 * $cos(2.0 * pi * k / 32.0));
        sin_t[k] = trig_round(6.0 * $sin(2.0 * pi * k / 32.0));
      end
      foreach (ahead[s]) begin
        ahead[s] = 0;
        partial_valid[s] = 0;
        for (int t = 0; t < 6; t++) begin
          total[s][t] = 0;
          part[s][t]  = 0;
        end
      end
    endfunction

    static function longint sext32(bit [31:0] v);
      return longint'($signed(v));
    endfunction

    static function bit not_above(longint target, longint last);
      bit [31:0] diff = 32'(target - last);
      return $signed(diff) <= 0;
    endfunction

    function automatic epl_t to_epl(longint v[6]);
      epl_t r;
      r.e_i = 32'(v[0]);
      r.e_q = 32'(v[1]);
      r.p_i = 32'(v[2]);
      r.p_q = 32'(v[3]);
      r.l_i = 32'(v[4]);
      r.l_q = 32'(v[5]);
      return r;
    endfunction

    // One served phase: the load, the bus block and its samples, the sample count on cycle 0
    function automatic corr_result serve(ctx_load_t ld, int set, bit [15:0] bus_block,
                                         iq_t samples[64], longint unsigned count, tic_t tic);
      corr_result res = new();
      ctx_t c = ld.ctx;
      band_e band = c.param.band;
      int len = (band == BAND_GLO) ? GLO_CODE_LEN : GPS_CODE_LEN;
      longint unsigned band_blocks = (band == BAND_GLO) ? (count >> 7) : (count >> 8);
      longint unsigned full = band_blocks - 64'(16'(band_blocks[15:0] - bus_block));
      longint unsigned base = (band == BAND_GLO) ? (full << 7) : (full << 8);
      bit [15:0] diff;
      bit running = (ld.state == SLOT_RUNNING);
      bit armed = (ld.state == SLOT_ARMED);
      bit start = 0;
      bit skip = 0;
      int skip_blocks = 0;
      status_code_e status = STATUS_NONE;
      // state
      bit [63:0] cp;
      longint cr, kr, e, l, frac, chip;
      int ms, dump_cnt, part_cnt, int_len, spacing, partial, profile;
      bit started, first, invalid, wipe, ra, ma, rate_pend, mode_pend;
      ctx_event_t ev = '0;

      res.store = '0;
      if (!ld.valid) return res;
      res.store.valid = 1;
      res.store.slot  = ld.slot;

      // LIFECYCLE
      if (ld.fault_report) begin
        status = STATUS_FAULT;
      end else if ((running || armed) && ld.disable_req) begin
        status = STATUS_DISABLED;
        ev.stopped = 1;
      end else if (running || armed) begin
        diff = bus_block - (armed ? c.param.start_block : c.ctrl.next_block);
        if ($signed(diff) < 0) begin
          res.store.write  = 1;
          res.store.pending = ahead[set];
          res.store.state  = {c.ctrl, c.code, c.rates, c.carr};
          res.store.events = ev;
          return res;
        end else if (diff == 0) begin
          start = armed;
        end else if (armed) begin
          status = STATUS_START_MISSED;
          ev.stopped = 1;
          ev.start_missed = 1;
        end else if (diff <= 64) begin
          skip = 1;
          skip_blocks = diff + 1;
        end else begin
          status = STATUS_RESYNC_LOST;
          ev.resync_lost = 1;
        end
      end else begin
        return res;
      end

      if (status != STATUS_NONE) begin
        dump_t d = '0;
        d.valid = 1;
        d.kind = DUMP_KIND_STATUS;
        d.status = status;
        d.slot = ld.slot;
        d.generation = ld.generation;
        d.band = band;
        d.sample_time = base;
        d.epoch = c.code.epoch;
        res.dumps.push_back(d);
        res.store.events = ev;
        ahead[set] = 0;
        partial_valid[set] = 0;
        for (int t = 0; t < 6; t++) begin
          total[set][t] = 0;
          part[set][t]  = 0;
        end
        return res;
      end

      // LOADED STATE
      cp = {c.carr.cycles, c.carr.frac};
      cr = sext32(c.rates.carr_rate);
      kr = longint'(c.rates.code_rate);
      e = longint'(c.code.epoch);
      frac = longint'(c.code.frac);
      chip = longint'(c.ctrl.chip);
      l = e + c.ctrl.behind - ahead[set];
      ms = c.ctrl.ms_in_bit;
      dump_cnt = c.ctrl.dump_cnt;
      part_cnt = c.ctrl.part_cnt;
      int_len = c.ctrl.int_len;
      spacing = c.ctrl.spacing;
      partial = c.ctrl.partial;
      wipe = c.ctrl.wipe;
      profile = c.ctrl.profile;
      started = c.ctrl.started;
      first = c.ctrl.first;
      invalid = c.ctrl.invalid;
      ra = c.ctrl.rate_applied;
      ma = c.ctrl.mode_applied;
      if (start) begin
        l = e;
        started = 0;
        invalid = 0;
        first = 1;
        ra = 0;
        ma = 0;
        partial_valid[set] = 0;
        ev.started = 1;
      end
      rate_pend = (ld.rate_req != ra);
      mode_pend = (ld.mode_req != ma);

      if (skip) begin
        // ADVANCE OVER THE MISSED BLOCKS
        longint unsigned n = 64 * skip_blocks;
        longint t;
        cp = cp + 64'(cr * longint'(n));
        t = frac + kr * longint'(n);
        frac = t % longint'(FRAC_ONE);
        chip = chip + t / longint'(FRAC_ONE);
        while (chip >= len) begin
          chip -= len;
          e++;
        end
        if (e > l) begin
          ms = (ms + int'(e - l)) % MS_IN_BIT;
          l  = e;
        end
        started = 0;
        invalid = 1;
        ev.skipped = 1;
      end

      // LATE RULE
      if (rate_pend && not_above(c.rate_b.target, l)) begin
        rate_pend = 0;
        ra = ld.rate_req;
        ev.rate_late = 1;
      end
      if (mode_pend && not_above(c.mode.target, l)) begin
        mode_pend = 0;
        ma = ld.mode_req;
        ev.mode_late = 1;
      end

      if (!skip) begin
        longint unsigned tic_band = (band == BAND_GLO) ? (tic.sample >> 1) : (tic.sample >> 2);
        bit tic_here = tic.active && ((tic_band >> 6) == full);
        for (int n = 0; n < 64; n++) begin
          bit epoch = 0;
          bit dump_now = 0;
          bit short_now = 0;
          bit started_before;
          longint snap[6];
          dump_t d = '0;
          int ms_cur;
          int ms_epoch;
          // 1. epoch test
          if (e > l) begin
            epoch = 1;
            l = e;
            ms = (ms + 1) % MS_IN_BIT;
          end
          ms_epoch = ms;
          // 2. counters
          started_before = started;
          if (epoch) begin
            if (started) begin
              dump_cnt--;
              if (part_cnt != 0) begin
                part_cnt--;
                if (part_cnt == 0) begin
                  for (int t = 0; t < 6; t++) part[set][t] = total[set][t];
                  partial_valid[set] = 1;
                end
              end
              if (dump_cnt == 0) begin
                dump_now = 1;
              end
            end
            if (dump_now || !started) begin
              d.int_len = int_len;
              d.profile = profile;
              d.flags.first = first;
              d.flags.invalid = invalid;
              d.flags.partial_valid = partial_valid[set];
              for (int t = 0; t < 6; t++) snap[t] = total[set][t];
              d.partial = partial_valid[set] ? to_epl(part[set]) : '0;
              for (int t = 0; t < 6; t++) total[set][t] = 0;
              started = 1;
              dump_cnt = int_len;
              part_cnt = partial;
              partial_valid[set] = 0;
            end
          end
          // 3. updates
          if (epoch && mode_pend && (e == longint'(c.mode.target))) begin
            if (started_before && !dump_now) begin
              short_now = 1;
              d.int_len = int_len;
              d.profile = profile;
              d.flags.first = first;
              d.flags.invalid = invalid;
              d.flags.partial_valid = partial_valid[set];
              d.flags.short_int = 1;
              for (int t = 0; t < 6; t++) snap[t] = total[set][t];
              d.partial = partial_valid[set] ? to_epl(part[set]) : '0;
              for (int t = 0; t < 6; t++) total[set][t] = 0;
            end
            int_len = c.mode.int_len;
            spacing = c.mode.spacing;
            partial = c.mode.partial;
            wipe = c.mode.wipe;
            profile = c.mode.profile;
            if (c.mode.align) ms = c.mode.ms_in_bit;
            dump_cnt = int_len;
            part_cnt = partial;
            partial_valid[set] = 0;
            ma = ld.mode_req;
            mode_pend = 0;
            ev.mode_applied = 1;
          end
          if (dump_now || short_now) begin
            first   = 0;
            invalid = 0;
          end
          if (epoch && rate_pend && (e == longint'(c.rate_b.target))) begin
            longint t;
            cr = sext32(c.rate_a.carr_rate);
            kr = longint'(c.rate_a.code_rate);
            cp = cp + (64'(longint'(c.rate_b.carr_step)) << 16);
            t  = frac + (longint'(c.rate_b.code_step) <<< 17);
            if (t < 0) begin
              t += FRAC_ONE;
              chip--;
              if (chip < 0) begin
                chip += len;
                e--;
              end
            end else if (t >= FRAC_ONE) begin
              t -= FRAC_ONE;
              chip++;
              if (chip == len) begin
                chip = 0;
                e++;
              end
            end
            frac = t;
            ra = ld.rate_req;
            rate_pend = 0;
            ev.rate_applied = 1;
          end
          if (dump_now || short_now) begin
            d.valid = 1;
            d.kind = DUMP_KIND_DUMP;
            d.status = STATUS_NONE;
            d.slot = ld.slot;
            d.generation = ld.generation;
            d.band = band;
            d.sample_time = base + ((band == BAND_GLO) ? 2 * n : 4 * n);
            d.epoch = 32'(l);
            d.rate_applied = ra;
            d.mode_applied = ma;
            d.carr_rate = 32'(cr);
            d.code_rate = 32'(kr);
            d.total = to_epl(snap);
            d.setting.rate_hw = c.param.rate_hw;
            d.setting.mode_hw = c.param.mode_hw;
            d.setting.fdma = c.param.fdma;
            d.setting.ms_in_bit = 5'(ms_epoch);
            d.setting.int_len = 5'(int_len);
            d.setting.spacing = 3'(spacing);
            d.setting.partial = 5'(partial);
            d.setting.wipe = wipe;
            d.setting.profile = 3'(profile);
            res.dumps.push_back(d);
          end
          ms_cur = (e < l) ? (ms + MS_IN_BIT - 1) % MS_IN_BIT : ms;
          // measurement latch
          if (tic_here && ((tic_band % 64) == n)) begin
            latch_t q = '0;
            q.valid = 1;
            q.slot = ld.slot;
            q.generation = ld.generation;
            q.band = band;
            q.tic_number = tic.number;
            q.epoch = 32'(e);
            q.chip = 10'(chip);
            q.code_frac = 32'(frac);
            q.ms_in_bit = 5'(ms_cur);
            q.carr_cycles = cp[63:32];
            q.carr_frac = cp[31:0];
            q.carr_rate = 32'(cr);
            q.code_rate = 32'(kr);
            res.latches.push_back(q);
          end
          // 4. correlation
          if (started) begin
            int k = cp[31:27];
            int si = samples[n].i;
            int sq = samples[n].q;
            int ir = si * cos_t[k] + sq * sin_t[k];
            int qr = sq * cos_t[k] - si * sin_t[k];
            int d8 = (spacing == 0) ? 8 : spacing;
            longint x = chip * longint'(FRAC_ONE) + frac;
            longint off = longint'(d8) <<< 29;
            longint tap[3];
            if ((band == BAND_GLO) && wipe && (ms_cur >= 10)) begin
              ir = -ir;
              qr = -qr;
            end
            tap[0] = (x + off) >>> 32;
            tap[1] = chip;
            tap[2] = (x - off) >>> 32;
            for (int t = 0; t < 3; t++) begin
              int sg = code_bit(band, c.param.prn, tap[t]) ? -1 : 1;
              total[set][2*t] += sg * ir;
              total[set][2*t+1] += sg * qr;
            end
          end
          // 5. advance
          cp = cp + 64'(cr);
          frac += kr;
          if (frac >= FRAC_ONE) begin
            frac -= FRAC_ONE;
            chip++;
            if (chip == len) begin
              chip = 0;
              e++;
            end
          end
        end
      end

      // STORE
      res.store.write = 1;
      res.store.pending = (e > l);
      res.store.events = ev;
      res.store.state.carr.cycles = cp[63:32];
      res.store.state.carr.frac = cp[31:0];
      res.store.state.rates.carr_rate = 32'(cr);
      res.store.state.rates.code_rate = 32'(kr);
      res.store.state.code.epoch = 32'(e);
      res.store.state.code.frac = 32'(frac);
      res.store.state.ctrl.next_block = bus_block + 1;
      res.store.state.ctrl.chip = 10'(chip);
      res.store.state.ctrl.ms_in_bit = 5'(ms);
      res.store.state.ctrl.dump_cnt = 5'(dump_cnt);
      res.store.state.ctrl.part_cnt = 5'(part_cnt);
      res.store.state.ctrl.behind = (e < l);
      res.store.state.ctrl.rate_applied = ra;
      res.store.state.ctrl.mode_applied = ma;
      res.store.state.ctrl.started = started;
      res.store.state.ctrl.first = first;
      res.store.state.ctrl.invalid = invalid;
      res.store.state.ctrl.int_len = 5'(int_len);
      res.store.state.ctrl.spacing = 3'(spacing);
      res.store.state.ctrl.partial = 5'(partial);
      res.store.state.ctrl.wipe = wipe;
      res.store.state.ctrl.profile = 3'(profile);
      ahead[set] = (e > l);
      return res;
    endfunction
  endclass

endpackage
