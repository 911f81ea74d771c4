// Signal source and reference model of the bit synchronization testbench.
package bsync_tb_pkg;

  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_rec_pkg::*;

  // TIME MARK
  // The 30 bits as printed in the reference thesis on the multi-antenna GPS/GLONASS receiver,
  // section 2.3.5.2, first bit sent on the left.
  localparam string MARK_TEXT = "111110001101110101000010010110";
  localparam int MARK_LEN = 30;

  int unsigned mark_bits[MARK_LEN];

  // Reads the printed bits and checks them against the 1 + x^3 + x^5 recurrence from all ones.
  function automatic int load_mark();
    int unsigned lfsr[MARK_LEN];
    int mismatches = 0;
    for (int i = 0; i < MARK_LEN; i++) begin
      mark_bits[i] = (MARK_TEXT[i] == "1") ? 1 : 0;
      lfsr[i] = (i < 5) ? 1 : (lfsr[i-3] ^ lfsr[i-5]);
      if (lfsr[i] != mark_bits[i]) mismatches++;
    end
    return mismatches;
  endfunction

  function automatic int mod20(longint value);
    longint r = value % 20;
    return int'((r < 0) ? r + 20 : r);
  endfunction

  function automatic int lead_of(longint value);
    longint mag = (value < 0) ? -value : value;
    int index = 0;
    for (int i = 0; i < 32; i++) begin
      if (mag[i]) index = i;
    end
    return index;
  endfunction

  function automatic int soft_of(longint value, int scale);
    int shift = (scale > 5) ? scale - 5 : 0;
    longint scaled = value >>> shift;
    if (scaled > 127) return 127;
    if (scaled < -127) return -127;
    return int'(scaled);
  endfunction

  // One dump as the engine would put it on the bus
  typedef struct {
    bit     status;
    int     slot;
    int     generation;
    bit     glo;
    bit     first;
    bit     invalid;
    bit     partial_valid;
    int     int_len;
    longint epoch;
    longint sample_time;
    int     ms_in_bit;
    int     set_len;
    int     spacing;
    int     set_partial;
    bit     wipe;
    bit     mode_hw;
    int     profile;
    longint prompt;
    longint prompt_partial;
  } tb_dump_t;

  typedef struct {
    int threshold_gps;
    int margin_gps;
    int threshold_glo;
    int margin_glo;
    int mark_errors;
    bit auto_align;
    int int_len;
    int profile;
  } tb_cfg_t;

  // REFERENCE MODEL OF ONE SLOT
  // Written from the bit synchronization rules with plain integer arithmetic: the histogram
  // decisions search all bins every time, and positions come from the % operator.
  class slot_model;
    int     slot;
    bit     valid;
    int     generation;
    bit     glo;
    int     stage;  // 0 none, 1 searching, 2 meander found, 3 synchronized
    int     hist                                                           [20];
    int     best;
    int     second;
    int     meander;
    int     edge_pos;
    int     residue;
    bit     last_valid;
    longint last_epoch;
    longint last_time;
    bit     last_wipe;
    bit     last_piece;
    bit     last_sign;
    bit     good;
    longint sum_first;
    longint sum;
    int     scale;
    bit     scale_set;
    int     window                                                         [ $];
    int     fill;
    int     batch                                                          [ $];
    longint batch_epoch;
    longint batch_time;
    bit     batch_mark;
    bit     batch_inverted;
    int     batch_index;
    longint mark_epoch;
    int     mark_count;
    bit     mark_inverted;
    int     mark_errors;
    int     commit;  // 0 NONE, 1 WANTED, 2 ISSUED, 3 DONE, 4 REFUSED
    int     syncs;
    int     marks;
    longint sync_epoch;
    rec_t   expected                                                       [ $];

    function new(int slot);
      this.slot = slot;
      valid = 0;
      commit = 0;
      syncs = 0;
      marks = 0;
      clear();
    endfunction

    function void clear();
      stage = 0;
      foreach (hist[i]) hist[i] = 0;
      best = 0;
      second = 0;
      meander = 0;
      edge_pos = 0;
      residue = 0;
      last_valid = 0;
      last_epoch = 0;
      last_time = 0;
      last_wipe = 0;
      last_piece = 0;
      last_sign = 0;
      good = 0;
      sum_first = 0;
      sum = 0;
      scale = 0;
      scale_set = 0;
      window.delete();
      fill = 0;
      batch.delete();
      batch_epoch = 0;
      batch_time = 0;
      batch_mark = 0;
      batch_inverted = 0;
      batch_index = 0;
      mark_epoch = 0;
      mark_count = 0;
      mark_inverted = 0;
      mark_errors = 0;
    endfunction

    function void send_batch();
      rec_t r;
      if (batch.size() == 0) return;
      r = '0;
      r.kind = REC_SYMBOLS;
      r.slot = 8'(slot);
      r.flags[9:6] = 4'(generation);
      r.flags[13] = glo;
      r.sample_time = 48'(batch_time);
      r.aux = 16'(batch.size());
      r.payload[31:0] = 32'(batch_epoch);
      r.payload[39:32] = glo ? 8'd10 : 8'd20;
      r.payload[40] = glo;
      r.payload[41] = batch_mark;
      r.payload[42] = batch_inverted;
      r.payload[52:48] = 5'(batch_index);
      foreach (batch[i]) r.payload[64+8*i+:8] = 8'(batch[i]);
      expected.push_back(r);
      batch.delete();
      batch_mark = 0;
    endfunction

    // Returns 1 when the dump declares the bit edge, 2 when it finds a time mark.
    function int take(tb_dump_t d, tb_cfg_t cfg);
      bit use_it;
      bit contiguous;
      bit piece;
      bit sign;
      int result = 0;
      if (d.status) begin
        if (valid && stage != 0 && d.generation == generation) begin
          send_batch();
          clear();
          valid = 0;
        end
        return 0;
      end
      if (d.first) begin
        clear();
        valid = 1;
        stage = 1;
        generation = d.generation;
        glo = d.glo;
        commit = 0;
      end
      use_it = valid && stage != 0 && d.generation == generation;
      if (!use_it) return 0;

      contiguous = last_valid && (d.epoch - d.int_len == last_epoch);
      piece = (d.int_len == 1) && !d.invalid;
      // The sign as sent: a GLONASS piece in the second half of the bit was negated by the
      // engine when the wipe of its integration was on.
      sign = d.prompt < 0;
      if (glo && (d.first ? d.wipe : last_wipe) && (d.ms_in_bit + 19) % 20 >= 10) sign = !sign;

      // search
      if ((stage == 1 || stage == 2) && piece && last_piece && contiguous && sign != last_sign) begin
        if (search(d, cfg)) begin
          result += 1;
          if (cfg.auto_align && d.mode_hw) commit = 1;
        end
      end

      // symbols, from the dump that declares the bit edge on
      if (stage == 3) result += cut(d, contiguous, cfg);

      last_valid = 1;
      last_epoch = d.epoch;
      last_time  = d.sample_time;
      last_wipe  = d.wipe;
      last_piece = piece;
      last_sign  = sign;
      return result;
    endfunction

    function bit search(tb_dump_t d, tb_cfg_t cfg);
      int p = (d.ms_in_bit + 19) % 20;
      int threshold = glo ? cfg.threshold_glo : cfg.threshold_gps;
      int margin = glo ? cfg.margin_glo : cfg.margin_gps;
      int values[$];
      int top = 0;
      int top_pos = 0;
      int x, y, k;
      if (hist[p] < 65535) hist[p]++;
      if (stage == 1) begin
        for (int q = 0; q < (glo ? 10 : 20); q++) begin
          int v = glo ? hist[q] + hist[q+10] : hist[q];
          if (v > 65535) v = 65535;
          values.push_back(v);
          if (v > top) begin
            top = v;
            top_pos = q;
          end
        end
        values.rsort();
        best   = values[0];
        second = values[1];
        if (best >= threshold && best - second >= margin) begin
          if (!glo) begin
            stage = 3;
            edge_pos = top_pos;
            residue = mod20(d.epoch + edge_pos - d.ms_in_bit);
            syncs++;
            sync_epoch = d.epoch;
            return 1;
          end
          stage   = 2;
          meander = top_pos;
        end
      end
      if (stage == 2 && (p % 10) == meander) begin
        k = (p + 10) % 20;
        x = hist[p];
        y = hist[k];
        if (((x > y) ? x : y) >= threshold && ((x > y) ? x - y : y - x) >= margin) begin
          stage = 3;
          edge_pos = (x > y) ? k : p;
          residue = mod20(d.epoch + edge_pos - d.ms_in_bit);
          syncs++;
          sync_epoch = d.epoch;
          return 1;
        end
      end
      return 0;
    endfunction

    function int cut(tb_dump_t d, bit contiguous, tb_cfg_t cfg);
      int pe = mod20(d.epoch - residue);
      int ps = mod20(pe - d.int_len);
      bit split = glo && ps == 0 && d.int_len == 20 && d.partial_valid;
      bit broken = !contiguous || d.invalid || d.int_len < 1 || d.int_len > 20 ||
                   (ps + d.int_len > 20) || (glo && ps < 10 && ps + d.int_len > 10 && !split);
      longint v;
      if (broken) begin
        send_batch();
        good = 0;
        fill = 0;
        return 0;
      end
      if (ps == 0) begin
        good = 1;
        sum_first = 0;
        sum = 0;
        if (batch.size() == 0) begin
          batch_epoch = last_epoch;
          batch_time  = last_time;
        end
      end
      v = d.prompt;
      if (!glo) begin
        sum += v;
      end else if (split) begin
        sum_first = d.prompt_partial;
        sum = last_wipe ? d.prompt - d.prompt_partial : d.prompt_partial - d.prompt;
      end else if (ps >= 10) begin
        sum += last_wipe ? v : -v;
      end else begin
        sum_first += v;
      end
      sum_first = longint'(int'(sum_first));
      sum = longint'(int'(sum));
      if (pe == 0 && good) return finish(d, cfg);
      return 0;
    endfunction

    function int finish(tb_dump_t d, tb_cfg_t cfg);
      longint first = glo ? sum_first : sum;
      int use_scale = scale_set ? scale : lead_of(first);
      int target = lead_of(sum);
      int found = 0;
      int errors;
      if (glo) batch.push_back(soft_of(sum_first, use_scale));
      batch.push_back(soft_of(sum, use_scale));
      scale_set = 1;
      scale = use_scale + ((target > use_scale) ? 1 : (target < use_scale) ? -1 : 0);
      if (glo) begin
        window.push_back(sum_first >= 0);
        window.push_back(sum <= 0);
        while (window.size() > MARK_LEN) void'(window.pop_front());
        fill = (fill + 2 > MARK_LEN) ? MARK_LEN : fill + 2;
        if (fill == MARK_LEN) begin
          errors = 0;
          for (int i = 0; i < MARK_LEN; i++) errors += (window[i] != mark_bits[i]);
          if (errors <= cfg.mark_errors || MARK_LEN - errors <= cfg.mark_errors) begin
            found = 1;
            fill = 0;
            mark_epoch = d.epoch;
            if (mark_count < 65535) mark_count++;
            mark_inverted = !(errors <= cfg.mark_errors);
            mark_errors = mark_inverted ? MARK_LEN - errors : errors;
            batch_mark = 1;
            batch_inverted = mark_inverted;
            batch_index = batch.size() - 1;
            marks++;
          end
        end
      end
      if (batch.size() == 32) send_batch();
      return found ? 2 : 0;
    endfunction

    function ctx_mode_t commit_mode(tb_dump_t d, tb_cfg_t cfg);
      ctx_mode_t m = '0;
      int ahead = mod20(residue - d.epoch);
      int length = (cfg.int_len < 1 || cfg.int_len > 20) ? 20 : cfg.int_len;
      if (ahead < 2) ahead += 20;
      m.target = 32'(d.epoch + ahead);
      m.align = 1'b1;
      m.ms_in_bit = '0;
      m.int_len = 5'(length);
      m.spacing = 3'(d.spacing);
      m.partial = (glo && length == 20) ? 5'd10 : 5'd0;
      m.wipe = glo;
      m.profile = 3'(cfg.profile);
      return m;
    endfunction

    function logic [31:0] reg_word(int w);
      logic [31:0] value = '0;
      case (w)
        0: begin
          value[1:0] = 2'(valid ? stage : 0);
          value[6:4] = 3'(commit);
          value[8] = glo;
          value[15:12] = 4'(generation);
          value[20:16] = 5'(edge_pos);
          value[27:24] = 4'(meander);
          if (!valid) value = {25'd0, 3'(commit), 4'd0};
        end
        1: value = valid ? {16'(second), 16'(best)} : '0;
        2: value = valid ? 32'(mark_epoch) : '0;
        default: value = valid ? {3'd0, 5'(mark_errors), 7'd0, mark_inverted, 16'(mark_count)} : '0;
      endcase
      return value;
    endfunction
  endclass

endpackage
