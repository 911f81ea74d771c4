class lmk_host;

  lmk_axil_driver  axil;
  lmk_axi_mem      mem;

  bit [31:0]       ring_base;
  int unsigned     ring_size;
  int unsigned     rd_index;         // software copy of REC_RD_INDEX
  bit [1:0]        last_resp;        // response of the last write_word or read_word
  int unsigned     bad_responses;    // non-OKAY responses to helper accesses

  function new(lmk_axil_driver axil, lmk_axi_mem mem);
    this.axil = axil;
    this.mem = mem;
  endfunction

  // REGISTER ACCESS
  task write(bit [15:0] addr, bit [31:0] data);
    bit [1:0] resp;
    axil.write(addr, data, resp);
    if (resp != RESP_OKAY) begin
      bad_responses++;
      $error("host: write %h = %h answered %0d", addr, data, resp);
    end
  endtask

  task read(bit [15:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    axil.read(addr, data, resp);
    if (resp != RESP_OKAY) begin
      bad_responses++;
      $error("host: read %h answered %0d", addr, resp);
    end
  endtask

  // RECORD RING
  task setup_ring(bit [31:0] base, int unsigned size, int unsigned coal_count = 1,
                  int unsigned coal_timeout = 0, bit enable = 1'b1);
    ring_base = base;
    ring_size = size;
    rd_index = 0;
    write(R_REC_CTRL, 32'h0);
    write(R_REC_BASE, base);
    write(R_REC_SIZE, size);
    write(R_REC_RD_INDEX, 32'h0);
    write(R_REC_COAL_COUNT, coal_count);
    write(R_REC_COAL_TIMEOUT, coal_timeout);
    write(R_REC_CTRL, 32'h2);
    write(R_REC_CTRL, {31'h0, enable});
  endtask

  function lmk_record entry(int unsigned index);
    bit [63:0] beats[8];
    lmk_record r;
    for (int k = 0; k < 8; k++) beats[k] = mem.read64(ring_base + 64 * index + 8 * k);
    r = lmk_record::from_beats(beats);
    r.index = index;
    return r;
  endfunction

  task drain(ref lmk_record q[$]);
    bit [31:0] wr;
    read(R_REC_WR_INDEX, wr);
    if (wr >= ring_size) $error("host: REC_WR_INDEX %0d outside a ring of %0d", wr, ring_size);
    while (rd_index != wr && wr < ring_size) begin
      q.push_back(entry(rd_index));
      rd_index = (rd_index + 1) % ring_size;
    end
    write(R_REC_RD_INDEX, rd_index);
  endtask

  // SLOT WINDOW
  function bit [15:0] slot_addr(int unsigned slot, int unsigned offset);
    return 16'(32'(R_SLOT_BASE) + 32'(R_SLOT_STRIDE) * slot + offset);
  endfunction

  task write_word(int unsigned slot, int unsigned word, bit [63:0] value);
    bit [1:0] resp_lo;
    bit [1:0] resp_hi;
    axil.write(slot_addr(slot, 8 * word), value[31:0], resp_lo);
    axil.write(slot_addr(slot, 8 * word + 4), value[63:32], resp_hi);
    last_resp = resp_lo | resp_hi;
  endtask

  task read_word(int unsigned slot, int unsigned word, output bit [63:0] value);
    bit [1:0] resp_lo;
    bit [1:0] resp_hi;
    axil.read(slot_addr(slot, 8 * word), value[31:0], resp_lo);
    axil.read(slot_addr(slot, 8 * word + 4), value[63:32], resp_hi);
    last_resp = resp_lo | resp_hi;
  endtask

  task arm(int unsigned slot, output bit [1:0] resp);
    axil.write(slot_addr(slot, 32'(R_SLOT_CTRL)), 32'h1, resp);
  endtask

  // "disable" is a keyword
  task disable_slot(int unsigned slot, output bit [1:0] resp);
    axil.write(slot_addr(slot, 32'(R_SLOT_CTRL)), 32'h2, resp);
  endtask

  task commit_rate(int unsigned slot, bit [31:0] carr_rate, bit [31:0] code_rate,
                   bit [15:0] carr_step, bit [15:0] code_step, bit [31:0] target,
                   output bit [1:0] resp, output longint unsigned b_cycle);
    write(R_RATE_CARR, carr_rate);
    write(R_RATE_CODE, code_rate);
    write(R_RATE_STEPS, {code_step, carr_step});
    write(R_RATE_TARGET, target);
    axil.write(slot_addr(slot, 32'(R_SLOT_CTRL)), 32'h4, resp);
    b_cycle = axil.last_b_cycle;
  endtask

  task commit_mode(int unsigned slot, bit [4:0] int_len, bit [2:0] spacing, bit [4:0] partial,
                   bit wipe, bit [2:0] profile, bit align, bit [4:0] ms_in_bit, bit [31:0] target,
                   output bit [1:0] resp, output longint unsigned b_cycle);
    lmk_ctx_pkg::ctx_mode_t mode;
    mode = '0;
    mode.align = align;
    mode.ms_in_bit = ms_in_bit;
    mode.int_len = int_len;
    mode.spacing = spacing;
    mode.partial = partial;
    mode.wipe = wipe;
    mode.profile = profile;
    write(R_MODE_FIELDS, mode[31:0]);
    write(R_MODE_TARGET, target);
    axil.write(slot_addr(slot, 32'(R_SLOT_CTRL)), 32'h8, resp);
    b_cycle = axil.last_b_cycle;
  endtask

  // LOOP PROFILES AND BIT SYNCHRONIZATION
  task write_profile(int unsigned index, bit [31:0] ctrl, bit [31:0] pll_k[3], bit [31:0] fll_k[2],
                     bit [31:0] dll_k, bit [15:0] lock_threshold, bit [15:0] loss_time);
    bit [15:0] base = 16'(32'(lmk_reg_pkg::LOOP_PROFILE_BASE) + 32'(lmk_reg_pkg::LOOP_PROFILE_STRIDE) * index);
    write(base + lmk_reg_pkg::ADDR_LOOP_CTRL, ctrl);
    write(base + lmk_reg_pkg::ADDR_LOOP_PLL_K1, pll_k[0]);
    write(base + lmk_reg_pkg::ADDR_LOOP_PLL_K2, pll_k[1]);
    write(base + lmk_reg_pkg::ADDR_LOOP_PLL_K3, pll_k[2]);
    write(base + lmk_reg_pkg::ADDR_LOOP_FLL_K1, fll_k[0]);
    write(base + lmk_reg_pkg::ADDR_LOOP_FLL_K2, fll_k[1]);
    write(base + lmk_reg_pkg::ADDR_LOOP_DLL_K1, dll_k);
    write(base + lmk_reg_pkg::ADDR_LOOP_LOCK, {loss_time, lock_threshold});
  endtask

  // The pull-in and dynamic profiles of the loop specification
  task write_standard_profiles(int unsigned pull_in, int unsigned dynamic,
                               bit [15:0] lock_threshold = 16'd7680, bit [15:0] loss_time = 16'd50);
    bit [31:0] pll_k[3];
    bit [31:0] fll_k[2];
    pll_k = '{762921, 942405, 0};
    fll_k = '{43198337, 273745};
    write_profile(pull_in, 32'h0A, pll_k, fll_k, 439805, lock_threshold, loss_time);
    pll_k = '{3347765, 5424485, 150599};
    fll_k = '{10687488, 84440};
    write_profile(dynamic, 32'h0F, pll_k, fll_k, 109951, lock_threshold, loss_time);
  endtask

  task write_bsync(bit auto_align, int unsigned int_len, bit [15:0] gps_threshold,
                   bit [15:0] gps_margin, bit [15:0] glo_threshold, bit [15:0] glo_margin,
                   bit [4:0] mark_errors);
    write(lmk_reg_pkg::ADDR_BSYNC_CTRL, (32'(int_len) << lmk_reg_pkg::BSYNC_CTRL_INT_LEN_LSB) |
                                        32'(auto_align));
    write(lmk_reg_pkg::ADDR_BSYNC_GPS, {gps_margin, gps_threshold});
    write(lmk_reg_pkg::ADDR_BSYNC_GLO, {glo_margin, glo_threshold});
    write(lmk_reg_pkg::ADDR_BSYNC_MARK, 32'(mark_errors));
  endtask

  // Loop words at 0x50 + 4w and bit-sync words at 0x70 + 4w of a slot window
  task read_loop_word(int unsigned slot, int unsigned word, output bit [31:0] value,
                      output bit [1:0] resp);
    axil.read(slot_addr(slot, 32'h50 + 4 * word), value, resp);
  endtask

  task read_bsync_word(int unsigned slot, int unsigned word, output bit [31:0] value,
                       output bit [1:0] resp);
    axil.read(slot_addr(slot, 32'h70 + 4 * word), value, resp);
  endtask

endclass

// TRANSMISSION TIME
// Rebuilt from a measurement record by the formulas of the reference thesis on the multi-antenna
// GPS/GLONASS receiver (sections 2.2.5.3 and 2.3.5.3): a coarse term that counts whole data bits of
// 20 ms, and a fine term of whole code periods since the bit edge plus the code phase in chips.
// The bit count comes from the epoch count, because the testbench decodes no navigation message.
class lmk_meas;

  static function real chip_rate(bit glonass);
    return glonass ? 0.511e6 : 1.023e6;
  endfunction

  static function real coarse(bit [31:0] epoch, int unsigned ms_in_bit);
    return 20.0e-3 * real'((longint'(epoch) - longint'(ms_in_bit)) / 20);
  endfunction

  static function real fine(bit glonass, int unsigned ms_in_bit, int unsigned chip, bit [31:0] frac);
    return 1.0e-3 * ms_in_bit + (real'(chip) + real'(frac) / 4294967296.0) / chip_rate(glonass);
  endfunction

  // Seconds, from the MEAS record's words 0 to 2
  static function real transmit_time(bit glonass, bit [31:0] word[12]);
    int unsigned chip = word[1][9:0];
    int unsigned ms_in_bit = word[1][20:16];
    return coarse(word[0], ms_in_bit) + fine(glonass, ms_in_bit, chip, word[2]);
  endfunction

  // The generator's transmission time at an antenna for input sample n, in the same origin
  static function real truth(lmk_sig_gen gen, int sat, int antenna, longint unsigned n);
    return gen.code_chips(sat, antenna, n) / chip_rate(gen.sats[sat].glonass);
  endfunction

endclass

// SOFTWARE LOOPS
// The host reads dump records from the ring as they arrive and closes a floating-point FLL, PLL
// and DLL for each slot it owns, committing new rates through the rate channel with the target one
// integration after the dump.
virtual class lmk_commit_listener;
  pure virtual function void committed(int unsigned slot, bit [31:0] carr_rate, bit [31:0] code_rate,
                                       bit [31:0] target, bit [1:0] resp, longint unsigned b_cycle);
endclass

typedef struct {
  bit          on;
  bit          glonass;
  int unsigned int_len;       // ms
  int unsigned spacing;       // eighths of a chip, 0 for 8
  real         sample_rate;   // band samples per second
  real         if_hz;         // NCO frequency of zero Doppler
  real         carrier_hz;
  real         chip_hz;       // code rate without Doppler
  real         freq;          // NCO frequency, Hz
  real         velocity;      // PLL integrator, Hz
  real         code;          // code NCO, chips per second
  bit [31:0]   epoch;         // last dump epoch, unwrapped
  bit          have_prompt;
  real         prompt_i;
  real         prompt_q;
  int unsigned dumps;
  int unsigned commits;
  int unsigned refused;
  real         phase_error;   // cycles, last dump
  real         code_error;    // chips, last dump
  real         lock_sum[$];   // cos 2 phi estimate per dump
  real         freq_log[$];   // NCO frequency committed per dump, Hz
} lmk_soft_slot_t;

class lmk_soft_loop;

  lmk_host            host;
  lmk_commit_listener listener;
  lmk_soft_slot_t     slots[48];
  lmk_record          records[$];    // every record read from the ring, in order
  int unsigned        poll_cycles = 2000;
  bit                 stop;
  bit                 running;

  real                pll_bandwidth = 10.0;   // Hz
  real                fll_bandwidth = 4.0;
  real                dll_bandwidth = 1.0;

  function new(lmk_host host);
    this.host = host;
    foreach (slots[s]) slots[s].on = 1'b0;
  endfunction

  // The slot's rates and epoch at arm time, and the satellite's nominal frequencies
  function void own(int unsigned slot, bit glonass, int channel, int unsigned int_len,
                    int unsigned spacing, bit [31:0] carr_rate, bit [31:0] code_rate,
                    bit [31:0] epoch, real mixer_hz);
    lmk_soft_slot_t state;
    state.on = 1'b1;
    state.glonass = glonass;
    state.int_len = int_len;
    state.spacing = spacing;
    state.sample_rate = glonass ? 20.0e6 : 10.0e6;
    state.carrier_hz = glonass ? 1602.0e6 + 0.5625e6 * channel : 1575.42e6;
    state.chip_hz = lmk_meas::chip_rate(glonass);
    state.if_hz = state.carrier_hz - 1590.0e6 - mixer_hz;
    state.freq = real'($signed(carr_rate)) / 4294967296.0 * state.sample_rate;
    state.velocity = state.freq;
    state.code = real'(code_rate) / 4294967296.0 * state.sample_rate;
    state.epoch = epoch;
    state.have_prompt = 1'b0;
    state.dumps = 0;
    state.commits = 0;
    state.refused = 0;
    slots[slot] = state;
  endfunction

  function bit [31:0] carrier_word(int unsigned slot);
    return 32'(longint'($floor(slots[slot].freq / slots[slot].sample_rate * 4294967296.0 + 0.5)));
  endfunction

  function bit [31:0] code_word(int unsigned slot);
    return 32'(longint'($floor(slots[slot].code / slots[slot].sample_rate * 4294967296.0 + 0.5)));
  endfunction

  static function real magnitude(real i, real q);
    return $sqrt(i * i + q * q);
  endfunction

  // Totals of a dump, the partial and the remainder combined by sign agreement of the prompt
  static function void combine(lmk_record r, output real value[6]);
    for (int k = 0; k < 6; k++) value[k] = real'($signed(r.word[k]));
    if (r.flags[3]) begin
      real first[6];
      real second[6];
      bit agree;
      for (int k = 0; k < 6; k++) begin
        first[k] = real'($signed(r.word[6 + k]));
        second[k] = value[k] - first[k];
      end
      agree = (first[2] < 0.0) == (second[2] < 0.0);
      for (int k = 0; k < 6; k++) value[k] = agree ? first[k] + second[k] : first[k] - second[k];
    end
  endfunction

  task run();
    running = 1'b1;
    while (!stop) begin
      lmk_record fresh[$];
      repeat (poll_cycles) @(posedge host.axil.tb.clk);
      host.drain(fresh);
      foreach (fresh[r]) begin
        records.push_back(fresh[r]);
        if (fresh[r].type_ == 8'd0 && fresh[r].slot < 48 && slots[fresh[r].slot].on) update(fresh[r]);
      end
    end
    running = 1'b0;
  endtask

  task update(lmk_record r);
    int unsigned s = r.slot;
    real value[6];
    real t;
    real phase;
    real freq_error = 0.0;
    real early;
    real late;
    real offset;
    real w0;
    bit [31:0] target;
    bit [1:0] resp;
    bit [31:0] carr_word;
    bit [31:0] code_rate_word;
    longint unsigned b_cycle;
    bit [15:0] delta;

    delta = r.aux - slots[s].epoch[15:0];
    slots[s].epoch += 32'(delta);
    slots[s].dumps++;
    if (r.flags[1]) begin
      slots[s].have_prompt = 1'b0;
      return;
    end
    combine(r, value);
    t = 1.0e-3 * slots[s].int_len;

    // DISCRIMINATORS
    phase = (value[2] == 0.0) ? 0.25 : $atan(value[3] / value[2]) / 6.283185307179586;
    if (slots[s].have_prompt) begin
      real cross_product = slots[s].prompt_i * value[3] - slots[s].prompt_q * value[2];
      real dot_product = slots[s].prompt_i * value[2] + slots[s].prompt_q * value[3];
      if (dot_product != 0.0) freq_error = $atan(cross_product / dot_product) / (6.283185307179586 * t);
    end
    early = magnitude(value[0], value[1]);
    late = magnitude(value[4], value[5]);
    offset = (slots[s].spacing == 0 ? 8 : slots[s].spacing) / 8.0;
    slots[s].code_error = (early + late == 0.0) ? 0.0 : (1.0 - offset) * (early - late) / (early + late);
    slots[s].phase_error = phase;
    slots[s].lock_sum.push_back((value[2] * value[2] - value[3] * value[3]) /
                                (value[2] * value[2] + value[3] * value[3] + 1.0e-9));
    slots[s].prompt_i = value[2];
    slots[s].prompt_q = value[3];
    slots[s].have_prompt = 1'b1;

    // FILTERS
    w0 = pll_bandwidth / 0.53;
    slots[s].velocity += t * (w0 * w0 * phase + 4.0 * fll_bandwidth * freq_error);
    slots[s].freq = slots[s].velocity + 1.414 * w0 * phase;
    slots[s].code = slots[s].chip_hz * (1.0 + (slots[s].freq - slots[s].if_hz) / slots[s].carrier_hz) +
                    4.0 * dll_bandwidth * slots[s].code_error;

    // COMMIT
    slots[s].freq_log.push_back(slots[s].freq);
    carr_word = carrier_word(s);
    code_rate_word = code_word(s);
    target = slots[s].epoch + slots[s].int_len;
    host.commit_rate(s, carr_word, code_rate_word, 16'h0, 16'h0, target, resp, b_cycle);
    if (resp == 2'b00) slots[s].commits++;
    else slots[s].refused++;
    if (listener != null) listener.committed(s, carr_word, code_rate_word, target, resp, b_cycle);
  endtask

endclass
