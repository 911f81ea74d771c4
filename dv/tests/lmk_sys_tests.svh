class lmk_strobe_log extends lmk_fe_listener;
  longint unsigned last_cycle;
  longint unsigned last_index;
  bit              seen;

  virtual function void on_strobe(longint unsigned cycle, longint unsigned index, bit [3:0] valid,
                                  bit [3:0] i[4], bit [3:0] q[4]);
    last_cycle = cycle;
    last_index = index;
    seen = 1'b1;
  endfunction

  // Cycle time of a cycle at the nominal strobe rate
  function longint unsigned cycle_time(longint unsigned cycle);
    return 2 * last_index + (cycle - last_cycle);
  endfunction

  // Input sample counter N in a cycle
  function longint unsigned sample_count(longint unsigned cycle);
    longint unsigned t = cycle_time(cycle);
    return (t + 1) / 2;
  endfunction
endclass

class lmk_reg_entry;
  bit [15:0] addr;
  string     name;
  string     access;   // RO, RW, W1C, WC
  bit [31:0] reset;
  bit [31:0] mask;     // RW bits, or W1C bits
  bit        check;    // reset value is fixed
  bit [31:0] minimum;  // RW value below this answers SLVERR
  bit [31:0] maximum;  // RW value above this answers SLVERR

  function new(bit [15:0] addr, string name, string access, bit [31:0] reset, bit [31:0] mask,
               bit check = 1'b1, bit [31:0] minimum = 0, bit [31:0] maximum = '1);
    this.addr = addr;
    this.name = name;
    this.access = access;
    this.reset = reset;
    this.mask = mask;
    this.check = check;
    this.minimum = minimum;
    this.maximum = maximum;
  endfunction

  function bit allowed(bit [31:0] value);
    return value >= minimum && value <= maximum;
  endfunction
endclass

`ifndef LMK_NO_TRACK
typedef class lmk_track_bench;
typedef class lmk_acq_bench;
typedef class lmk_loop_bench;
typedef class lmk_loop_coeffs;
`endif

class lmk_sys_tests;

  // The restart test's event storm runs in a forked process, which must see this flag itself
  static bit storm_stop;

  static task run(input string name, input lmk_env env, output bit found);
    found = 1'b1;
    case (name)
      "sys_reg_reset": sys_reg_reset(env);
      "sys_reg_rw_random": sys_reg_rw_random(env);
      "sys_init_first_access": sys_init_first_access(env);
      "sys_sample_counter": sys_sample_counter(env);
      "sys_ring_full": sys_ring_full(env);
      "sys_axi_error": sys_axi_error(env);
      "sys_axi_backpressure": sys_axi_backpressure(env);
      "sys_pps": sys_pps(env);
      "sys_tic": sys_tic(env);
      "sys_events": sys_events(env);
      "sys_irq_coalesce": sys_irq_coalesce(env);
      "sys_strobe_mismatch": sys_strobe_mismatch(env);
      "sys_random_start": sys_random_start(env);
      "sys_slot_window_b2b": sys_slot_window_b2b(env);
      "sys_slot_unit_words": sys_slot_unit_words(env);
      "sys_irq_set_clear": sys_irq_set_clear(env);
      "sys_rec_restart_drop": sys_rec_restart_drop(env);
`ifndef LMK_NO_TRACK
      "sys_tic_missing_slot": sys_tic_missing_slot(env);
      "sys_rec_all_sources": sys_rec_all_sources(env);
      "sys_reset_snap": sys_reset_snap(env);
      "sys_reset_search": sys_reset_search(env);
      "sys_reset_loop": sys_reset_loop(env);
      "sys_reset_clone": sys_reset_clone(env);
      "sys_tic_late_latch": sys_tic_late_latch(env);
      "sys_tic_behind": sys_tic_behind(env);
      "sys_reg_sticky": sys_reg_sticky(env);
`endif
      default: lmk_rec_tests::run(name, env, found);
    endcase
  endtask

  // HELPERS
  static function void add(ref lmk_reg_entry regs[$], input bit [15:0] addr, input string name,
                           input string access, input bit [31:0] reset, input bit [31:0] mask,
                           input bit check = 1'b1, input bit [31:0] minimum = 0,
                           input bit [31:0] maximum = '1);
    lmk_reg_entry entry = new(addr, name, access, reset, mask, check, minimum, maximum);
    regs.push_back(entry);
  endfunction

  static function void register_table(ref lmk_reg_entry regs[$]);
    bit [15:0] dfe;
    add(regs, R_ID, "ID", "RO", 32'h4C4D4B31, 0);
    add(regs, R_VERSION, "VERSION", "RO", 32'h00010000, 0);
    add(regs, R_FE_CTRL, "FE_CTRL", "RW", 0, 32'h3F);
    add(regs, R_STATUS, "STATUS", "RO", 32'h5, 0);
    add(regs, R_IRQ_STATUS, "IRQ_STATUS", "W1C", 0, 32'hFFF7F);
    add(regs, R_IRQ_ENABLE, "IRQ_ENABLE", "RW", 0, 32'hFFF7F);
    add(regs, R_IRQ_LINES, "IRQ_LINES", "RO", 0, 0);
    add(regs, R_STROBE_ERR, "STROBE_ERR", "W1C", 0, 32'hF);
    add(regs, R_CTX_CORRECTED, "CTX_CORRECTED", "RO", 0, 0);
    add(regs, R_CTX_UNCORRECTED, "CTX_UNCORRECTED", "RO", 0, 0);
    add(regs, R_LATE_UPDATES, "LATE_UPDATES", "RO", 0, 0);
    add(regs, R_RING_OVERRUNS, "RING_OVERRUNS", "RO", 0, 0);
    for (int a = 0; a < 4; a++) begin
      dfe = 16'(32'(R_DFE_BASE) + 32'(R_DFE_STRIDE) * a);
      add(regs, dfe + 16'h00, $sformatf("DC_CTRL%0d", a), "RW", 0, 32'hF);
      add(regs, dfe + 16'h04, $sformatf("GPS_FCW%0d", a), "RW", 0, '1);
      add(regs, dfe + 16'h08, $sformatf("GLO_FCW%0d", a), "RW", 0, '1);
      add(regs, dfe + 16'h0C, $sformatf("REQ_SHIFT%0d", a), "RW", 0, 32'hFF);
      add(regs, dfe + 16'h10, $sformatf("AGC_CTRL%0d", a), "RW", 32'h00082001, 32'h000F3F01);
      add(regs, dfe + 16'h14, $sformatf("AGC_LIMITS%0d", a), "RW", 32'h3F00, 32'h3F3F);
      add(regs, dfe + 16'h18, $sformatf("AGC_TARGET%0d", a), "RW", 0, 32'h3FFFF);
      add(regs, dfe + 16'h1C, $sformatf("AGC_DEADBAND%0d", a), "RW", 0, 32'h3FFFF);
      for (int h = 0; h < 4; h++)
        add(regs, dfe + 16'h20 + 16'(4 * h), $sformatf("HIST%0d_%0d", h, a), "RO", 0, 0);
      add(regs, dfe + 16'h30, $sformatf("GAIN%0d", a), "RO", 32, 0);
    end
    for (int a = 0; a < 4; a++) begin
      bit [15:0] notch = 16'(32'(R_NOTCH_BASE) + 32'(R_NOTCH_STRIDE) * a);
      add(regs, notch + R_BLANK_CTRL, $sformatf("BLANK_CTRL%0d", a), "RW", 32'h1000, 32'hFF0F1F01);
      add(regs, notch + R_BLANK_WINDOW, $sformatf("BLANK_WINDOW%0d", a), "RW", 8, 32'hF);
      add(regs, notch + R_BLANK_COUNT, $sformatf("BLANK_COUNT%0d", a), "RO", 0, 0);
      add(regs, notch + R_NOTCH_STATUS, $sformatf("NOTCH_STATUS%0d", a), "RO", 0, 0);
      add(regs, notch + R_NOTCH_CTRL0, $sformatf("NOTCH_CTRL0_%0d", a), "RW", 32'h05031060, 32'h1F1F1FF3);
      add(regs, notch + R_NOTCH_FREQ0, $sformatf("NOTCH_FREQ0_%0d", a), "RW", 0, '1);
      add(regs, notch + R_NOTCH_TRACK0, $sformatf("NOTCH_TRACK0_%0d", a), "RO", 0, 0);
      add(regs, notch + R_NOTCH_POWER0, $sformatf("NOTCH_POWER0_%0d", a), "RO", 0, 0);
      add(regs, notch + R_NOTCH_CTRL1, $sformatf("NOTCH_CTRL1_%0d", a), "RW", 32'h05031060, 32'h1F1F1FF3);
      add(regs, notch + R_NOTCH_FREQ1, $sformatf("NOTCH_FREQ1_%0d", a), "RW", 0, '1);
      add(regs, notch + R_NOTCH_TRACK1, $sformatf("NOTCH_TRACK1_%0d", a), "RO", 0, 0);
      add(regs, notch + R_NOTCH_POWER1, $sformatf("NOTCH_POWER1_%0d", a), "RO", 0, 0);
    end
    add(regs, R_GPS_BLOCK, "GPS_BLOCK", "RO", 0, 0, 1'b0);
    add(regs, R_GLO_BLOCK, "GLO_BLOCK", "RO", 0, 0, 1'b0);
    add(regs, R_SCRUB_CTRL, "SCRUB_CTRL", "RW", 32'h01000001, 32'hFFFF0001);
    add(regs, R_RATE_CARR, "RATE_CARR", "RW", 0, '1);
    add(regs, R_RATE_CODE, "RATE_CODE", "RW", 0, '1);
    add(regs, R_RATE_STEPS, "RATE_STEPS", "RW", 0, '1);
    add(regs, R_RATE_TARGET, "RATE_TARGET", "RW", 0, '1);
    add(regs, R_MODE_FIELDS, "MODE_FIELDS", "RW", 0, 32'h7FFFFF);
    add(regs, R_MODE_TARGET, "MODE_TARGET", "RW", 0, '1);
    add(regs, R_SAMPLE_LO, "SAMPLE_LO", "RO", 0, 0, 1'b0);
    add(regs, R_SAMPLE_HI, "SAMPLE_HI", "RO", 0, 0);
    add(regs, R_TIC_CTRL, "TIC_CTRL", "RW", 0, 32'h1);
    add(regs, R_TIC_PERIOD, "TIC_PERIOD", "RW", 40000, 32'hFFFFFFFC, 1'b1, 40000);
    add(regs, R_TIC_FIRST_LO, "TIC_FIRST_LO", "RW", 0, 32'hFFFFFFFC);
    add(regs, R_TIC_FIRST_HI, "TIC_FIRST_HI", "RW", 0, '1);
    add(regs, R_TIC_NUMBER, "TIC_NUMBER", "RO", 0, 0);
    add(regs, R_TIC_SKIPPED, "TIC_SKIPPED", "RO", 0, 0);
    add(regs, R_PPS_CTRL, "PPS_CTRL", "RW", 0, 32'h1);
    add(regs, R_PPS_TIME_LO, "PPS_TIME_LO", "RW", 0, '1);
    add(regs, R_PPS_TIME_HI, "PPS_TIME_HI", "RW", 0, '1);
    add(regs, R_PPS_WIDTH, "PPS_WIDTH", "RW", 8000000, '1);
    add(regs, R_PPS_PERIOD_LO, "PPS_PERIOD_LO", "RW", 80000000, '1);
    add(regs, R_PPS_PERIOD_HI, "PPS_PERIOD_HI", "RW", 0, '1);
    add(regs, R_EVENT_CTRL, "EVENT_CTRL", "RW", 32'h50, 32'hF3);
    add(regs, R_EVENT0_MISSED, "EVENT0_MISSED", "RO", 0, 0);
    add(regs, R_EVENT1_MISSED, "EVENT1_MISSED", "RO", 0, 0);
    add(regs, R_REC_CTRL, "REC_CTRL", "RW", 0, 32'h1);
    add(regs, R_REC_BASE, "REC_BASE", "RW", 0, 32'hFFFFFFC0);
    add(regs, R_REC_SIZE, "REC_SIZE", "RW", 64, 32'hFFFF, 1'b1, 2);
    add(regs, R_REC_RD_INDEX, "REC_RD_INDEX", "RW", 0, 32'hFFFF);
    add(regs, R_REC_WR_INDEX, "REC_WR_INDEX", "RO", 0, 0);
    add(regs, R_REC_STATUS, "REC_STATUS", "RO", 32'h2, 0);
    add(regs, R_REC_COAL_COUNT, "REC_COAL_COUNT", "RW", 1, 32'hFFFF);
    add(regs, R_REC_COAL_TIMEOUT, "REC_COAL_TIMEOUT", "RW", 0, '1);
    add(regs, R_REC_NEXT_SEQ, "REC_NEXT_SEQ", "RO", 0, 0);
    for (int t = 0; t < 9; t++)
      add(regs, R_REC_DROPS + 16'(4 * t), $sformatf("REC_DROPS%0d", t), "RO", 0, 0);
    add(regs, R_CLONE_SLOTS, "CLONE_SLOTS", "RW", 0, 32'h33F3F);
    add(regs, R_CLONE_CODE_OFFSET, "CLONE_CODE_OFFSET", "RW", 0, '1);
    add(regs, R_CLONE_CARR_OFFSET, "CLONE_CARR_OFFSET", "RW", 0, '1);
    add(regs, R_CLONE_FREQ_OFFSET, "CLONE_FREQ_OFFSET", "RW", 0, '1);
    add(regs, R_CLONE_MODE, "CLONE_MODE", "RW", 1, 32'h71F);
    add(regs, R_CLONE_STATUS, "CLONE_STATUS", "RO", 0, 0);
    for (int p = 0; p < 8; p++) begin
      bit [15:0] profile = 16'(32'(R_LOOP_PROFILE_BASE) + 32'(R_LOOP_PROFILE_STRIDE) * p);
      add(regs, profile + R_LOOP_CTRL, $sformatf("LOOP_CTRL%0d", p), "RW", 2, 32'hF);
      add(regs, profile + R_LOOP_PLL_K1, $sformatf("LOOP_PLL_K1_%0d", p), "RW", 0, '1);
      add(regs, profile + R_LOOP_PLL_K2, $sformatf("LOOP_PLL_K2_%0d", p), "RW", 0, '1);
      add(regs, profile + R_LOOP_PLL_K3, $sformatf("LOOP_PLL_K3_%0d", p), "RW", 0, '1);
      add(regs, profile + R_LOOP_FLL_K1, $sformatf("LOOP_FLL_K1_%0d", p), "RW", 0, '1);
      add(regs, profile + R_LOOP_FLL_K2, $sformatf("LOOP_FLL_K2_%0d", p), "RW", 0, '1);
      add(regs, profile + R_LOOP_DLL_K1, $sformatf("LOOP_DLL_K1_%0d", p), "RW", 0, '1);
      add(regs, profile + R_LOOP_LOCK, $sformatf("LOOP_LOCK%0d", p), "RW", 0, '1);
    end
    add(regs, R_BSYNC_CTRL, "BSYNC_CTRL", "RW", 32'h1400, 32'h71F01);
    add(regs, R_BSYNC_GPS, "BSYNC_GPS", "RW", 0, '1);
    add(regs, R_BSYNC_GLO, "BSYNC_GLO", "RW", 0, '1);
    add(regs, R_BSYNC_MARK, "BSYNC_MARK", "RW", 0, 32'h1F);
    add(regs, R_SNAP_SOURCE, "SNAP_SOURCE", "RW", 0, 32'hF13);
    add(regs, R_SNAP_LENGTH, "SNAP_LENGTH", "RW", 65536, 32'h1FFFF, 1'b1, 0, 65536);
    add(regs, R_SNAP_RATE, "SNAP_RATE", "RW", 0, 32'h1);
    add(regs, R_SNAP_START_LO, "SNAP_START_LO", "RO", 0, 0);
    add(regs, R_SNAP_START_HI, "SNAP_START_HI", "RO", 0, 0);
    add(regs, R_SNAP_PHASE, "SNAP_PHASE", "RO", 0, 0);
    add(regs, R_SNAP_STATUS, "SNAP_STATUS", "RO", 0, 0);
    add(regs, R_ACQ_SIGNAL, "ACQ_SIGNAL", "RW", 0, 32'h13F);
    add(regs, R_ACQ_LAGS, "ACQ_LAGS", "RW", 0, 32'hFF00FF);
    add(regs, R_ACQ_BINS, "ACQ_BINS", "RW", 0, 32'hFFFFFF);
    add(regs, R_ACQ_BIN_SPACING, "ACQ_BIN_SPACING", "RW", 0, '1);
    add(regs, R_ACQ_INTEGRATION, "ACQ_INTEGRATION", "RW", 32'h101, 32'hFF0F);
    add(regs, R_ACQ_STATUS, "ACQ_STATUS", "RO", 0, 0);
    for (int k = 0; k < 4; k++) begin
      bit [15:0] result = 16'(32'(R_ACQ_RESULT_BASE) + 32'(R_ACQ_RESULT_STRIDE) * k);
      add(regs, result + R_ACQ_RESULT_POWER, $sformatf("ACQ_RESULT_POWER%0d", k), "RO", 0, 0);
      add(regs, result + R_ACQ_RESULT_CELL, $sformatf("ACQ_RESULT_CELL%0d", k), "RO", 0, 0);
    end
    add(regs, R_ACQ_NOISE_SUM, "ACQ_NOISE_SUM", "RO", 0, 0);
    add(regs, R_ACQ_NOISE_COUNT, "ACQ_NOISE_COUNT", "RO", 0, 0);
    add(regs, R_ATT_CTRL, "ATT_CTRL", "RW", 32'h18, 32'h3F);
    add(regs, R_ATT_SLIP, "ATT_SLIP", "RW", 32'h4000, 32'hFFFFFF);
    add(regs, R_ATT_STATUS, "ATT_STATUS", "RO", 0, 0);
    add(regs, R_ATT_SLIPS, "ATT_SLIPS", "RO", 0, 0);
    for (int p = 0; p < 36; p++) begin
      bit [15:0] pair = 16'(32'(R_ATT_PAIR_BASE) + 32'(R_ATT_PAIR_STRIDE) * p);
      add(regs, pair, $sformatf("ATT_PAIR%0d", p), "RW", 0, 32'h80003F3F);
      add(regs, pair + R_ATT_OFFSET, $sformatf("ATT_OFFSET%0d", p), "RW", 0, '1);
    end
    add(regs, R_AID_CTRL, "AID_CTRL", "RW", 100, 32'hFFFF);
    add(regs, R_AID_STATUS, "AID_STATUS", "RO", 32'h100, 0);
    add(regs, R_AID_TAKEN, "AID_TAKEN", "WC", 0, 0);
    add(regs, R_AID_DROP_A, "AID_DROP_A", "WC", 0, 0);
    add(regs, R_AID_DROP_B, "AID_DROP_B", "WC", 0, 0);
    add(regs, R_AID_DROP_C, "AID_DROP_C", "WC", 0, 0);
  endfunction

  // Commands, which read as 0
  static function bit command(bit [15:0] addr);
    return addr == R_CLONE_CTRL || addr == R_SNAP_CTRL || addr == R_ACQ_CTRL;
  endfunction

  static function bit mapped(bit [15:0] addr);
    lmk_reg_entry regs[$];
    if (addr >= 16'h1000 && addr < 16'h2800) return (addr & 16'h7F) != 16'h4C;
    if (command(addr)) return 1'b1;
    register_table(regs);
    foreach (regs[k]) if (regs[k].addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  // Registers outside the slot windows and the attitude unit's range, and slot STATUS and FLAGS,
  // answer two cycles after the last handshake
  static function bit fixed_time(bit [15:0] addr);
    if (addr >= R_ATT_CTRL && addr < R_AID_CTRL) return 1'b0;
    return addr < 16'h1000 || addr >= 16'h2800 || (addr[6:0] == 7'h44 || addr[6:0] == 7'h48);
  endfunction

  static task expect_read(lmk_env env, bit [15:0] addr, bit [31:0] value, string what);
    bit [31:0] data;
    bit [1:0] resp;
    env.axil.read(addr, data, resp);
    lmk_check(resp == RESP_OKAY && data == value,
              $sformatf("%s: read %h gave %h resp %0d, expected %h", what, addr, data, resp, value));
    if (fixed_time(addr))
      lmk_check(env.axil.last_r_cycle == env.axil.last_ar_cycle + 2,
                $sformatf("%s: RVALID %0d cycles after ARVALID handshake, expected 2", what,
                          env.axil.last_r_cycle - env.axil.last_ar_cycle));
  endtask

  static task expect_write(lmk_env env, bit [15:0] addr, bit [31:0] value, bit [1:0] want,
                           string what, bit [3:0] strb = 4'hF);
    bit [1:0] resp;
    longint unsigned last;
    env.axil.write(addr, value, resp, strb);
    lmk_check(resp == want, $sformatf("%s: write %h = %h strobes %h answered %0d, expected %0d",
                                      what, addr, value, strb, resp, want));
    last = (env.axil.last_aw_cycle > env.axil.last_w_cycle) ? env.axil.last_aw_cycle : env.axil.last_w_cycle;
    if (fixed_time(addr))
      lmk_check(env.axil.last_b_cycle == last + 2,
                $sformatf("%s: BVALID %0d cycles after the last handshake, expected 2", what,
                          env.axil.last_b_cycle - last));
  endtask

  static task bring_up(lmk_env env, lmk_strobe_log log = null);
    if (log != null) env.fe.add_listener(log);
    env.reset(8);
    env.wait_init();
  endtask

  static function void report(lmk_env env, string name, longint unsigned start);
    $display("%s: simulated %0d cycles (%0.3f ms)", name, env.cycle() - start,
             real'(env.cycle() - start) * 12.5e-6);
  endfunction

  // Drive an event pin level; the pin changes in the next cycle
  static task event_level(lmk_env env, int input_index, bit level);
    @(posedge env.tb.clk);
    env.tb.events[input_index] <= level;
  endtask

  static function void check_order(lmk_record recs[$], string what);
    for (int k = 1; k < recs.size(); k++)
      lmk_check(recs[k].seq > recs[k-1].seq,
                $sformatf("%s: record %0d seq %0d after seq %0d", what, k, recs[k].seq, recs[k-1].seq));
  endfunction

  // RESET HELPERS

  // Ready and valid outputs of both AXI ports, the interrupts, PPS and the gain words as seen at
  // a falling edge, which must all be low in reset and, but for BREADY, in the first cycle out of
  // it.
  // The gain register of the front end is 0 after reset and takes the manual gain one cycle
  // later (Front end, AGC), so the pins show 0.
  static function string reset_faults(lmk_env env, bit in_reset);
    string text = "";
    if (env.axil_vif.awready !== 1'b0) text = {text, " AWREADY"};
    if (env.axil_vif.wready !== 1'b0) text = {text, " WREADY"};
    if (env.axil_vif.arready !== 1'b0) text = {text, " ARREADY"};
    if (env.axil_vif.bvalid !== 1'b0) text = {text, " BVALID"};
    if (env.axil_vif.rvalid !== 1'b0) text = {text, " RVALID"};
    if (env.axi_vif.awvalid !== 1'b0) text = {text, " m_axi_awvalid"};
    if (env.axi_vif.wvalid !== 1'b0) text = {text, " m_axi_wvalid"};
    if (in_reset && env.axi_vif.bready !== 1'b0) text = {text, " m_axi_bready"};
    if (env.tb.irq !== 4'h0) text = {text, " irq_o"};
    if (env.tb.pps !== 1'b0) text = {text, " pps_o"};
    for (int a = 0; a < 4; a++)
      if (env.tb.fe_gain[a] !== 6'd0) text = {text, $sformatf(" fe_gain_o[%0d] %0d", a, env.tb.fe_gain[a])};
    return text;
  endfunction

  // Record bursts the master had started when the last reset ended, and BREADY in the first cycle
  // out of that reset
  static int unsigned bursts_at_release;
  static logic        bready_first;

  // Asserts rst_n at a random point of a cycle, after a few cycles of register reads and writes
  // when traffic is set, and holds it for the given cycles. A read of STATUS and a write of
  // RATE_CARR are held from inside the reset, and the slave must take them only after the
  // scheduler's 32 cycles of initialization. With hold_strobes set the strobes stop inside the
  // reset, so that a new bench sees input sample 0 after its configuration.
  static task reset_during(lmk_env env, string what, int unsigned cycles, bit hold_strobes, bit traffic = 1'b1);
    string faults;
    int unsigned bad = 0;
    longint unsigned first_out;
    longint unsigned ar_seen = 0;
    longint unsigned aw_seen = 0;
    longint unsigned w_seen = 0;
    bit [31:0] value = $urandom;
    bit [31:0] data;
    bit [31:0] status;
    bit [1:0] read_resp;
    bit [1:0] write_resp;

    fork
      begin
        if (traffic)
          fork
            forever begin
              bit [31:0] d;
              bit [1:0] r;
              env.axil.read(R_SAMPLE_LO, d, r);
              env.axil.write(R_RATE_TARGET, $urandom, r);
            end
          join_none
        env.wait_cycles(traffic ? 2 + $urandom_range(0, 18) : 0);
        @(posedge env.tb.clk);
        #(1 + $urandom_range(0, 10));
        env.tb.rst_n = 1'b0;
        disable fork;
      end
    join
    $display("%s: reset asserted at %0t (cycle %0d) for %0d cycles, %0d record bursts outstanding", what, $time,
             env.cycle(), cycles, env.mem.outstanding());
    if (hold_strobes) env.fe.period = 32'hFFFF_FFFF;
    env.axil.abort();
    env.tb.events <= '0;
    env.axil_vif.arvalid <= 1'b1;
    env.axil_vif.araddr <= R_STATUS;
    env.axil_vif.awvalid <= 1'b1;
    env.axil_vif.awaddr <= R_RATE_CARR;
    env.axil_vif.wvalid <= 1'b1;
    env.axil_vif.wdata <= value;
    env.axil_vif.wstrb <= 4'hF;

    // The block is in reset up to the second edge that samples rst_n high
    repeat (cycles) begin
      @(negedge env.tb.clk);
      faults = reset_faults(env, 1'b1);
      if (faults != "" && bad++ < 4) lmk_fail($sformatf("%s: in reset, cycle %0d:%s", what, env.cycle(), faults));
    end
    @(posedge env.tb.clk);
    env.tb.rst_n <= 1'b1;
    env.host.rd_index = 0;
    repeat (2) begin
      @(negedge env.tb.clk);
      faults = reset_faults(env, 1'b1);
      if (faults != "" && bad++ < 4)
        lmk_fail($sformatf("%s: cycle %0d before the block leaves reset:%s", what, env.cycle(), faults));
    end
    @(negedge env.tb.clk);
    first_out = env.cycle();
    bursts_at_release = env.mem.bursts;
    bready_first = env.axi_vif.bready;
    faults = reset_faults(env, 1'b0);
    if (faults != "") lmk_fail($sformatf("%s: first cycle out of reset:%s", what, faults));

    // The held accesses, taken in the first cycle the slave accepts them
    fork
      begin
        while (env.axil_vif.arready !== 1'b1 && env.cycle() < first_out + 2000) @(negedge env.tb.clk);
        ar_seen = env.cycle();
        @(posedge env.tb.clk);
        env.axil_vif.arvalid <= 1'b0;
        env.axil_vif.rready <= 1'b1;
        do @(negedge env.tb.clk); while (env.axil_vif.rvalid !== 1'b1 && env.cycle() < first_out + 3000);
        status = env.axil_vif.rdata;
        read_resp = env.axil_vif.rresp;
        @(posedge env.tb.clk);
        env.axil_vif.rready <= 1'b0;
      end
      begin
        while (env.axil_vif.awready !== 1'b1 && env.cycle() < first_out + 2000) @(negedge env.tb.clk);
        aw_seen = env.cycle();
        @(posedge env.tb.clk);
        env.axil_vif.awvalid <= 1'b0;
      end
      begin
        while (env.axil_vif.wready !== 1'b1 && env.cycle() < first_out + 2000) @(negedge env.tb.clk);
        w_seen = env.cycle();
        @(posedge env.tb.clk);
        env.axil_vif.wvalid <= 1'b0;
      end
    join
    env.axil_vif.bready <= 1'b1;
    do @(negedge env.tb.clk); while (env.axil_vif.bvalid !== 1'b1 && env.cycle() < first_out + 3000);
    write_resp = env.axil_vif.bresp;
    @(posedge env.tb.clk);
    env.axil_vif.bready <= 1'b0;

    $display("%s: ARREADY, AWREADY and WREADY first high %0d, %0d and %0d cycles after the first cycle out of reset",
             what, ar_seen - first_out, aw_seen - first_out, w_seen - first_out);
    lmk_check(env.axi_vif.bready === 1'b1, $sformatf("%s: m_axi_bready low once the slave takes accesses", what));
    lmk_check(ar_seen >= first_out + 32 && aw_seen >= first_out + 32 && w_seen >= first_out + 32,
              $sformatf("%s: a ready rose within the scheduler's 32 cycles of initialization", what));
    lmk_check(ar_seen < first_out + 1000 && aw_seen < first_out + 1000 && w_seen < first_out + 1000,
              $sformatf("%s: the held accesses were not taken within 1,000 cycles of reset", what));
    lmk_check(read_resp == RESP_OKAY && status == 32'h5,
              $sformatf("%s: STATUS read held through reset gave %h resp %0d, expected 5", what, status, read_resp));
    lmk_check(write_resp == RESP_OKAY, $sformatf("%s: RATE_CARR write held through reset answered %0d", what,
                                                 write_resp));
    expect_read(env, R_RATE_CARR, value, $sformatf("%s: RATE_CARR written in the first access", what));
    env.host.write(R_RATE_CARR, 0);
  endtask

  // Every register at its reset value, and every slot idle with zero context, loop and bit
  // synchronization words, after a reset in mid-operation
  static task check_reset_state(lmk_env env, string what);
    lmk_reg_entry regs[$];
    bit [31:0] data;
    bit [1:0] resp;
    int unsigned wrong = 0;
    bit [15:0] offsets[$];

    register_table(regs);
    foreach (regs[k]) begin
      if (!regs[k].check) continue;
      env.axil.read(regs[k].addr, data, resp);
      if (resp != RESP_OKAY || data != regs[k].reset) begin
        wrong++;
        if (wrong <= 10)
          lmk_fail($sformatf("%s: %s reads %h resp %0d after the reset, reset value %h", what, regs[k].name, data,
                             resp, regs[k].reset));
      end
    end
    for (int w = 0; w < 16; w++) offsets.push_back(16'(4 * w));
    offsets.push_back(R_SLOT_STATUS);
    offsets.push_back(R_SLOT_FLAGS);
    for (int w = 0; w < 8; w++) offsets.push_back(16'(32'h50 + 4 * w));
    for (int w = 0; w < 4; w++) offsets.push_back(16'(32'h70 + 4 * w));
    for (int s = 0; s < 48; s++) begin
      foreach (offsets[k]) begin
        env.axil.read(env.host.slot_addr(s, 32'(offsets[k])), data, resp);
        if (resp != RESP_OKAY || data != 0) begin
          wrong++;
          if (wrong <= 10)
            lmk_fail($sformatf("%s: slot %0d offset %h reads %h resp %0d after the reset", what, s, offsets[k],
                               data, resp));
        end
      end
    end
    lmk_check(env.mem.bursts == bursts_at_release,
              $sformatf("%s: %0d record bursts after the reset with the ring not configured", what,
                        env.mem.bursts - bursts_at_release));
    $display("%s: %0d registers and %0d slot words read after the reset, %0d wrong", what, regs.size(),
             48 * offsets.size(), wrong);
  endtask

  // The master's first record after the ring is configured again is an EVENT record with
  // sequence number 0 in entry 0
  static task first_record_after_reset(lmk_env env, string what, bit [31:0] base);
    int unsigned first = env.mem.bursts;
    longint unsigned limit;
    lmk_record recs[$];
    lmk_check(first == bursts_at_release,
              $sformatf("%s: %0d record bursts before the ring was configured", what, first - bursts_at_release));
    env.host.setup_ring(base, 64);
    env.host.write(R_EVENT_CTRL, 32'h51);
    event_level(env, 0, 1'b1);
    limit = env.cycle() + 2000;
    while (env.mem.done.size() == 0 || env.mem.done[$].number < first) begin
      if (env.cycle() > limit) break;
      @(posedge env.tb.clk);
    end
    event_level(env, 0, 1'b0);
    env.wait_cycles(100);
    foreach (env.mem.done[k]) begin
      if (env.mem.done[k].number != first) continue;
      lmk_check(env.mem.done[k].addr == base,
                $sformatf("%s: first burst after the reset at %h, ring base %h", what, env.mem.done[k].addr, base));
      lmk_check(env.mem.done[k].data[0][7:0] == 8'(REC_EVENT) && env.mem.done[k].data[0][63:32] == 0,
                $sformatf("%s: first record after the reset has type %0d sequence %0d", what,
                          env.mem.done[k].data[0][7:0], env.mem.done[k].data[0][63:32]));
    end
    lmk_check(env.mem.bursts == first + 1, $sformatf("%s: %0d bursts for one event edge after the reset", what,
                                                   env.mem.bursts - first));
    env.host.drain(recs);
    lmk_check(recs.size() == 1 && recs[0].type_ == 8'(REC_EVENT) && recs[0].seq == 0 && recs[0].aux == 0,
              $sformatf("%s: %0d records read after the reset, expected one EVENT record", what, recs.size()));
    env.host.write(R_EVENT_CTRL, 32'h50);
  endtask

  // COUNTING REGISTERS
  // Cycle time of a cycle from the strobe log, negative before the first strobe
  static function longint log_time(lmk_strobe_log log, longint unsigned cycle);
    if (!log.seen) return -1;
    return 2 * longint'(log.last_index) + (longint'(cycle) - longint'(log.last_cycle));
  endfunction

  // Value of SAMPLE_LO, GPS_BLOCK or GLO_BLOCK for a read that executes in the given cycle, by the
  // rules of the register section. A block shows from the cycle after the front end's done pulse,
  // which follows the strobe of the input sample that completes it by the done delay.
  static function bit [31:0] counting_value(bit [15:0] addr, lmk_strobe_log log, longint unsigned cycle);
    longint time_now = log_time(log, cycle);
    longint time_shown = log_time(log, cycle - lmk_model_pkg::lmk_model_dfe::DONE_DELAY - 1);
    longint last = (time_shown < 0) ? -1 : time_shown / 2;
    if (addr == R_SAMPLE_LO) return (time_now < 0) ? 0 : 32'((time_now + 1) / 2);
    if (addr == R_GPS_BLOCK)
      return (last < lmk_model_pkg::lmk_model_dfe::GPS_DONE_OFFSET) ? 32'hFFFF : 32'(16'((last - lmk_model_pkg::lmk_model_dfe::GPS_DONE_OFFSET) / 256));
    return (last < lmk_model_pkg::lmk_model_dfe::GLO_DONE_OFFSET) ? 32'hFFFF : 32'(16'((last - lmk_model_pkg::lmk_model_dfe::GLO_DONE_OFFSET) / 128));
  endfunction

  // Cycles from the strobe of the input sample that completes a block to the given cycle
  static function longint since_completion(bit [15:0] addr, lmk_strobe_log log, longint block,
                                           longint unsigned cycle);
    longint sample = (addr == R_GPS_BLOCK) ? 256 * block + lmk_model_pkg::lmk_model_dfe::GPS_DONE_OFFSET
                                           : 128 * block + lmk_model_pkg::lmk_model_dfe::GLO_DONE_OFFSET;
    return log_time(log, cycle) - 2 * sample;
  endfunction

  static function string counting_name(bit [15:0] addr);
    if (addr == R_SAMPLE_LO) return "SAMPLE_LO";
    if (addr == R_GPS_BLOCK) return "GPS_BLOCK";
    return "GLO_BLOCK";
  endfunction

  // Reads one counting register and returns the value read
  static task check_counting(lmk_env env, lmk_strobe_log log, bit [15:0] addr, string what, output bit [31:0] data);
    bit [1:0] resp;
    bit [31:0] expected;
    env.axil.read(addr, data, resp);
    expected = counting_value(addr, log, env.axil.last_ar_cycle + 1);
    lmk_check(resp == RESP_OKAY && data == expected,
              $sformatf("%s%s read in cycle time %0d after reset gave %h resp %0d, expected %h", counting_name(addr),
                        what, log_time(log, env.axil.last_ar_cycle + 1), data, resp, expected));
  endtask

  // REGISTER TESTS
  static task sys_reg_reset(lmk_env env);
    lmk_reg_entry regs[$];
    longint unsigned start;
    bit [31:0] data;
    bit [1:0] resp;
    bit [15:0] holes[$];
    bit [15:0] commands[3] = '{R_CLONE_CTRL, R_SNAP_CTRL, R_ACQ_CTRL};
    bit [15:0] counting[3] = '{R_SAMPLE_LO, R_GPS_BLOCK, R_GLO_BLOCK};
    bit [31:0] value;
    bit [31:0] last_value[3];
    int unsigned steps[3];
    int unsigned reads;
    longint shown_after[3];   // fewest cycles from a completion to a read that shows the block
    longint hidden_after[3];  // most cycles from a completion to a read that does not
    longint block;
    longint unsigned executed;
    lmk_strobe_log log;

    env.max_cycles = 400_000;
    log = new();
    env.fe.listeners.delete();
    bring_up(env, log);
    start = env.cycle();
    register_table(regs);

    // Counting registers from the first access until GPS block 2 and GLONASS block 5 show, read
    // back to back so that the reads fall within a few cycles of each completion
    last_value = '{0, 32'hFFFF, 32'hFFFF};
    steps = '{0, 0, 0};
    reads = 0;
    shown_after = '{0, 1000, 1000};
    hidden_after = '{0, -1, -1};
    while (log_time(log, env.cycle()) < 2 * 850) begin
      for (int k = 0; k < 3; k++) begin
        check_counting(env, log, counting[k], "", value);
        if (value != last_value[k]) steps[k]++;
        last_value[k] = value;
        reads++;
        if (k > 0) begin
          block = (value == 32'hFFFF) ? -1 : longint'(value);
          executed = env.axil.last_ar_cycle + 1;
          if (block >= 0 && since_completion(counting[k], log, block, executed) < shown_after[k])
            shown_after[k] = since_completion(counting[k], log, block, executed);
          if (since_completion(counting[k], log, block + 1, executed) > hidden_after[k])
            hidden_after[k] = since_completion(counting[k], log, block + 1, executed);
        end
        env.wait_cycles($urandom_range(3));
      end
    end
    $display("counting registers: blocks first seen %0d (GPS) and %0d (GLONASS) cycles after the completing strobe, not yet seen %0d and %0d cycles after it",
             shown_after[1], shown_after[2], hidden_after[1], hidden_after[2]);
    lmk_check(last_value[1] == 2 && last_value[2] == 5 && steps[1] == 3 && steps[2] == 6,
              $sformatf("counting registers end at GPS block %0d after %0d steps, GLONASS block %0d after %0d",
                        last_value[1], steps[1], last_value[2], steps[2]));
    $display("counting registers: %0d reads, SAMPLE_LO stepped %0d times, GPS_BLOCK %0d, GLO_BLOCK %0d", reads,
             steps[0], steps[1], steps[2]);

    // Reset values
    foreach (regs[k]) begin
      env.axil.read(regs[k].addr, data, resp);
      lmk_check(resp == RESP_OKAY, $sformatf("%s: read answered %0d", regs[k].name, resp));
      if (regs[k].check)
        lmk_check(data == regs[k].reset, $sformatf("%s: reset value %h, expected %h", regs[k].name,
                                                   data, regs[k].reset));
    end
    foreach (counting[k]) check_counting(env, log, counting[k], " among the reset values", value);
    for (int a = 0; a < 4; a++)
      lmk_check(env.tb.fe_gain[a] == 6'd32, $sformatf("fe_gain_o[%0d] is %0d after reset, expected 32",
                                                      a, env.tb.fe_gain[a]));
    lmk_check(env.tb.irq == 4'h0, $sformatf("irq_o %b after reset", env.tb.irq));
    lmk_check(env.tb.pps == 1'b0, "pps_o high after reset");

    // RO writes answer SLVERR and change nothing
    foreach (regs[k]) begin
      if (regs[k].access != "RO" || !regs[k].check) continue;
      expect_write(env, regs[k].addr, ~regs[k].reset, RESP_SLVERR, regs[k].name);
      expect_read(env, regs[k].addr, regs[k].reset, {regs[k].name, " after RO write"});
    end
    foreach (counting[k]) begin
      expect_write(env, counting[k], 32'h0000_1234, RESP_SLVERR, counting_name(counting[k]));
      check_counting(env, log, counting[k], " after RO write", value);
    end

    // W1C of a clear register stays clear, WC answers OKAY and leaves zero, RW takes its mask
    foreach (regs[k]) begin
      if (regs[k].access == "W1C") begin
        expect_write(env, regs[k].addr, '1, RESP_OKAY, regs[k].name);
        expect_read(env, regs[k].addr, 0, {regs[k].name, " after W1C of ones"});
      end
      if (regs[k].access == "WC") begin
        expect_write(env, regs[k].addr, '1, RESP_OKAY, regs[k].name);
        expect_read(env, regs[k].addr, 0, {regs[k].name, " after a clearing write"});
      end
      if (regs[k].access == "RW" && regs[k].allowed(regs[k].mask)) begin
        expect_write(env, regs[k].addr, '1, RESP_OKAY, regs[k].name);
        expect_read(env, regs[k].addr, regs[k].mask, {regs[k].name, " after writing ones"});
        expect_write(env, regs[k].addr, regs[k].reset, RESP_OKAY, regs[k].name);
      end else if (regs[k].access == "RW") begin
        expect_write(env, regs[k].addr, '1, RESP_SLVERR, regs[k].name);
        expect_read(env, regs[k].addr, regs[k].reset, {regs[k].name, " after a refused write"});
        expect_write(env, regs[k].addr, regs[k].maximum, RESP_OKAY, {regs[k].name, " at its maximum"});
        expect_read(env, regs[k].addr, regs[k].maximum, {regs[k].name, " at its maximum"});
        expect_write(env, regs[k].addr, regs[k].maximum + 1, RESP_SLVERR, {regs[k].name, " above its maximum"});
        expect_write(env, regs[k].addr, regs[k].reset, RESP_OKAY, regs[k].name);
      end
    end

    // WO bits read 0
    expect_read(env, R_TIC_CTRL, 0, "TIC_CTRL request bit");
    expect_read(env, R_REC_CTRL, 0, "REC_CTRL restart bit");
    foreach (commands[k]) begin
      bit [15:0] addr = commands[k];
      expect_write(env, addr, 32'hFFFF_FFFE, RESP_OKAY, "command without START");
      expect_write(env, addr, 32'h1, RESP_OKAY, "START with lane 0 off", 4'b1110);
      expect_read(env, addr, 0, "command register");
    end
    for (int s = 0; s < 48; s += 47) expect_read(env, env.host.slot_addr(s, 32'h40), 0, "slot CTRL");

    // Slot windows after initialization
    for (int s = 0; s < 48; s++) begin
      for (int w = 0; w < 8; w++) begin
        bit [63:0] value;
        env.host.read_word(s, w, value);
        lmk_check(env.host.last_resp == RESP_OKAY && value == 0,
                  $sformatf("slot %0d word %0d reads %h resp %0d after init", s, w, value,
                            env.host.last_resp));
      end
      expect_read(env, env.host.slot_addr(s, 32'h44), 0, $sformatf("slot %0d STATUS", s));
      expect_read(env, env.host.slot_addr(s, 32'h48), 0, $sformatf("slot %0d FLAGS", s));
    end
    for (int w = 5; w < 8; w++)
      expect_write(env, env.host.slot_addr(3, 8 * w), 32'h1234, RESP_SLVERR, "shadow word write");
    expect_write(env, env.host.slot_addr(3, 32'h40), 32'h0, RESP_SLVERR, "slot CTRL of no bit");
    expect_write(env, env.host.slot_addr(3, 32'h40), 32'h5, RESP_SLVERR, "slot CTRL of two bits");
    expect_write(env, env.host.slot_addr(3, 32'h40), 32'h11, RESP_SLVERR, "slot CTRL bit 4");
    expect_write(env, env.host.slot_addr(3, 32'h40), 32'h2, RESP_SLVERR, "slot CTRL with lane 0 off", 4'b1110);
    expect_write(env, env.host.slot_addr(3, 32'h40), 32'h4, RESP_SLVERR, "commit into an idle slot");
    expect_write(env, env.host.slot_addr(3, 32'h40), 32'h2, RESP_OKAY, "disable of an idle slot");
    expect_read(env, env.host.slot_addr(3, 32'h48), 32'h8, "refused flag after a refused commit");
    expect_write(env, env.host.slot_addr(3, 32'h48), 32'h8, RESP_OKAY, "FLAGS clear");
    expect_read(env, env.host.slot_addr(3, 32'h48), 32'h0, "FLAGS after W1C");

    // Words of the loops and bit synchronization take whole words, so a strobe low is refused
    // before the access reaches the unit
    for (int w = 0; w < 12; w++) begin
      bit [15:0] offset = (w < 8) ? R_SLOT_LOOP + 16'(4 * w) : R_SLOT_BSYNC + 16'(4 * (w - 8));
      expect_write(env, env.host.slot_addr(5, offset), 32'h1, RESP_SLVERR, "unit word with a lane off",
                   4'($urandom_range(14)));
      lmk_check(env.axil.last_b_cycle == (env.axil.last_aw_cycle > env.axil.last_w_cycle ?
                                          env.axil.last_aw_cycle : env.axil.last_w_cycle) + 2,
                "refused unit word write not answered two cycles after its last handshake");
    end

    // The attitude unit refuses a strobe low in the same way
    expect_write(env, R_ATT_CTRL, 32'h1, RESP_SLVERR, "attitude word with a lane off",
                 4'($urandom_range(14)));
    expect_read(env, R_ATT_CTRL, 32'h18, "ATT_CTRL after a refused write");

    // Unmapped, misaligned and not built
    holes = '{16'h001C, 16'h0024, 16'h003C, 16'h0050, 16'h00FC, 16'h0134, 16'h01FC, 16'h020C,
              16'h023C, 16'h0258, 16'h02FC, 16'h0338, 16'h033C, 16'h034C, 16'h03FC, 16'h0424,
              16'h043C, 16'h0464, 16'h04FC, 16'h051C, 16'h05FC, 16'h0620, 16'h063C, 16'h07E0,
              16'h07FC, 16'h0810, 16'h08FC, 16'h0920, 16'h09FC, 16'h0A1C, 16'h0AFC, 16'h0B08,
              16'h0B0C, 16'h0B48, 16'h0BFC, 16'h0C30, 16'h0FFC, 16'h104C, 16'h17CC, 16'h2800,
              16'h8000, 16'hFFFC};
    foreach (holes[k]) lmk_check(!mapped(holes[k]), $sformatf("hole %h is in the register table", holes[k]));
    while (holes.size() < 72) begin
      bit [15:0] addr = 16'h0500 + 16'($urandom_range(16'h01BF)) * 4;
      if (!mapped(addr)) holes.push_back(addr);
    end
    foreach (holes[k]) begin
      env.axil.read(holes[k], data, resp);
      lmk_check(resp == RESP_SLVERR, $sformatf("read of unmapped %h answered %0d", holes[k], resp));
      expect_write(env, holes[k], 32'hFFFFFFFF, RESP_SLVERR, "unmapped");
    end
    foreach (regs[k]) begin
      bit [15:0] addr = regs[k].addr | 16'($urandom_range(1, 3));
      env.axil.read(addr, data, resp);
      lmk_check(resp == RESP_SLVERR, $sformatf("misaligned read %h answered %0d", addr, resp));
      if (regs[k].access == "RW") begin
        expect_write(env, addr, ~regs[k].reset, RESP_SLVERR, "misaligned");
        expect_read(env, regs[k].addr, regs[k].reset, {regs[k].name, " after misaligned write"});
      end
    end
    env.fe.listeners.delete();
    report(env, "sys_reg_reset", start);
  endtask

  static task sys_reg_rw_random(lmk_env env);
    lmk_reg_entry regs[$];
    lmk_reg_entry rw[$];
    bit [31:0] shadow[bit [15:0]];
    longint unsigned start;

    env.max_cycles = 400_000;
    env.axil.delay_percent = 30;
    env.axil.valid_delay_max = 3;
    env.axil.ready_delay_max = 3;
    bring_up(env);
    start = env.cycle();
    register_table(regs);

    // Registers whose value would start traffic keep their reset value
    foreach (regs[k])
      if (regs[k].access == "RW" && regs[k].addr != R_REC_CTRL && regs[k].addr != R_TIC_CTRL &&
          regs[k].addr != R_PPS_CTRL && regs[k].addr != R_IRQ_ENABLE && regs[k].addr != R_FE_CTRL)
        rw.push_back(regs[k]);
    foreach (rw[k]) shadow[rw[k].addr] = rw[k].reset;

    repeat (600) begin
      lmk_reg_entry entry = rw[$urandom_range(rw.size() - 1)];
      bit [31:0] value = $urandom;
      bit [3:0] strb = 4'($urandom_range(15));
      bit [31:0] lanes;
      bit [31:0] next;
      bit [1:0] want;
      // The attitude unit takes whole words, as the units of the slot windows do
      if (!fixed_time(entry.addr)) strb = 4'hF;
      lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      if ($urandom_range(3) == 32'd0 && entry.minimum > 0) value = $urandom_range(entry.minimum);
      if ($urandom_range(3) == 32'd0 && entry.maximum != '1)
        value = $urandom_range(entry.maximum + 1, entry.maximum - 1);
      next = ((shadow[entry.addr] & ~lanes) | (value & lanes)) & entry.mask;
      want = entry.allowed(next) ? RESP_OKAY : RESP_SLVERR;
      expect_write(env, entry.addr, value, want, entry.name, strb);
      if (want == RESP_OKAY) shadow[entry.addr] = next;
      if ($urandom_range(1) == 32'd1) begin
        lmk_reg_entry probe = rw[$urandom_range(rw.size() - 1)];
        expect_read(env, probe.addr, shadow[probe.addr], probe.name);
      end
    end
    foreach (rw[k]) expect_read(env, rw[k].addr, shadow[rw[k].addr], rw[k].name);

    // A write and a read of one register ready together: the read returns the value written
    env.axil.delay_percent = 0;
    begin
      int unsigned together = 0;
      repeat (40) begin
        lmk_reg_entry entry = rw[$urandom_range(rw.size() - 1)];
        bit [31:0] value = ($urandom & entry.mask) | entry.minimum;
        bit [31:0] old_value = shadow[entry.addr];
        bit [31:0] data;
        bit [1:0] wresp;
        bit [1:0] rresp;
        longint unsigned write_ready;
        if (value > entry.maximum) value = entry.maximum;
        fork
          env.axil.write(entry.addr, value, wresp);
          env.axil.read(entry.addr, data, rresp);
        join
        shadow[entry.addr] = value & entry.mask;
        write_ready = (env.axil.last_aw_cycle > env.axil.last_w_cycle) ? env.axil.last_aw_cycle
                                                                       : env.axil.last_w_cycle;
        if (write_ready == env.axil.last_ar_cycle) begin
          together++;
          lmk_check(data == shadow[entry.addr],
                    $sformatf("%s: read ready with the write returned %h, expected the new value %h",
                              entry.name, data, shadow[entry.addr]));
        end else if (write_ready > env.axil.last_ar_cycle) begin
          lmk_check(data == old_value, $sformatf("%s: read ahead of the write returned %h, expected %h",
                                                 entry.name, data, old_value));
        end
      end
      $display("write and read ready on the same cycle %0d times of 40", together);
      lmk_check(together > 0, "no write and read became ready on the same cycle");
    end

    // Slot context words 0 to 4 of idle slots
    begin
      bit [63:0] words[int];
      repeat (60) begin
        int s = $urandom_range(47);
        int w = $urandom_range(4);
        bit [63:0] value = {$urandom, $urandom};
        env.host.write_word(s, w, value);
        lmk_check(env.host.last_resp == RESP_OKAY, $sformatf("slot %0d word %0d write answered %0d",
                                                             s, w, env.host.last_resp));
        words[s * 8 + w] = value;
      end
      foreach (words[key]) begin
        bit [63:0] value;
        env.host.read_word(key / 8, key % 8, value);
        lmk_check(value == words[key], $sformatf("slot %0d word %0d reads %h, wrote %h", key / 8,
                                                 key % 8, value, words[key]));
      end
    end
    report(env, "sys_reg_rw_random", start);
  endtask

  static task sys_sample_counter(lmk_env env);
    longint unsigned start;
    bit [31:0] data;
    bit [1:0] resp;

    env.max_cycles = 100_000;
    start = env.cycle();

    // SAMPLE_LO against the strobes, released from both strobe phases
    for (int cycles = 5; cycles <= 6; cycles++) begin
      lmk_strobe_log log = new();
      env.fe.listeners.delete();
      env.fe.add_listener(log);
      env.reset(cycles);
      env.wait_init();
      for (int gap = 0; gap < 4; gap++) begin
        env.wait_cycles(10 + gap);
        env.axil.read(R_SAMPLE_LO, data, resp);
        lmk_check(data == 32'(log.sample_count(env.axil.last_ar_cycle + 1)),
                  $sformatf("SAMPLE_LO %0d read in cycle time %0d after a reset of %0d cycles, expected %0d",
                            data, log.cycle_time(env.axil.last_ar_cycle + 1), cycles,
                            log.sample_count(env.axil.last_ar_cycle + 1)));
      end
      expect_read(env, R_SAMPLE_HI, 0, "SAMPLE_HI");
    end
    env.fe.listeners.delete();
    report(env, "sys_sample_counter", start);
  endtask

  static task sys_init_first_access(lmk_env env);
    longint unsigned start;
    longint unsigned released;
    longint unsigned accepted;
    bit [31:0] data;
    bit [1:0] resp;
    bit [63:0] value;

    env.max_cycles = 300_000;
    start = env.cycle();

    // Read ID held from inside reset
    @(posedge env.tb.clk);
    env.tb.rst_n <= 1'b0;
    env.axil.idle();
    @(posedge env.tb.clk);
    env.axil_vif.arvalid <= 1'b1;
    env.axil_vif.araddr <= R_STATUS;
    env.axil_vif.awvalid <= 1'b1;
    env.axil_vif.awaddr <= R_IRQ_ENABLE;
    env.axil_vif.wvalid <= 1'b1;
    env.axil_vif.wdata <= 32'h0000_0001;
    env.axil_vif.wstrb <= 4'hF;
    repeat (20) begin
      @(posedge env.tb.clk);
      lmk_check(!env.axil_vif.arready && !env.axil_vif.awready && !env.axil_vif.wready,
                "AXI-Lite ready during reset");
    end
    env.tb.rst_n <= 1'b1;
    released = env.cycle() + 1;

    // First handshakes after init
    fork
      begin
        do @(posedge env.tb.clk); while (!env.axil_vif.arready);
        accepted = env.cycle();
        env.axil_vif.arvalid <= 1'b0;
        env.axil_vif.rready <= 1'b1;
        do @(posedge env.tb.clk); while (!env.axil_vif.rvalid);
        env.axil_vif.rready <= 1'b0;
        lmk_check(env.axil_vif.rresp == RESP_OKAY && env.axil_vif.rdata[0],
                  $sformatf("first read of STATUS gave %h resp %0d, init_done must be set",
                            env.axil_vif.rdata, env.axil_vif.rresp));
      end
      begin
        do @(posedge env.tb.clk); while (!env.axil_vif.awready);
        env.axil_vif.awvalid <= 1'b0;
      end
      begin
        do @(posedge env.tb.clk); while (!env.axil_vif.wready);
        env.axil_vif.wvalid <= 1'b0;
      end
    join
    $display("reset released in cycle %0d, first read accepted in cycle %0d", released, accepted);
    lmk_check(accepted - released < 1000, "first access accepted more than 1,000 cycles after reset");
    env.axil_vif.bready <= 1'b1;
    do @(posedge env.tb.clk); while (!env.axil_vif.bvalid);
    env.axil_vif.bready <= 1'b0;
    lmk_check(env.axil_vif.bresp == RESP_OKAY, "first write after init refused");
    expect_read(env, R_IRQ_ENABLE, 1, "IRQ_ENABLE written as the first access");

    // Slot access as the first access after a second reset
    env.reset(5);
    env.axil.write(env.host.slot_addr(7, 8), 32'hCAFE_0001, resp);
    lmk_check(resp == RESP_OKAY, $sformatf("slot write as the first access answered %0d", resp));
    env.host.read_word(7, 1, value);
    lmk_check(value == 64'hCAFE_0001, $sformatf("slot 7 CARR reads %h", value));
    expect_read(env, R_IRQ_ENABLE, 0, "IRQ_ENABLE after reset");

    // Reset in mid-traffic: record bursts outstanding on the master, and a register write whose
    // address is taken and whose data never comes
    env.host.setup_ring(32'h0010_0000, 16);
    expect_write(env, R_EVENT_CTRL, 32'hF3, RESP_OKAY, "EVENT_CTRL");
    expect_write(env, R_FE_CTRL, 32'h0F, RESP_OKAY, "FE_CTRL");
    env.mem.aw_ready_percent = 30;
    env.mem.w_ready_percent = 50;
    env.mem.b_delay_percent = 100;
    env.mem.b_delay_max = 60;
    storm_stop = 1'b0;
    fork
      while (!storm_stop) begin
        env.tb.events <= ~env.tb.events;
        env.wait_cycles(6);
      end
    join_none
    begin
      bit [1:0] r;
      longint unsigned limit = env.cycle() + 20_000;
      repeat (40) env.axil.write(R_RATE_CARR, $urandom, r);
      while (env.mem.outstanding() < 2 && env.cycle() < limit) env.axil.write(R_RATE_CARR, $urandom, r);
    end
    lmk_check(env.mem.outstanding() >= 2, $sformatf("%0d record bursts outstanding before the reset",
                                                   env.mem.outstanding()));
    env.axil_vif.awvalid <= 1'b1;
    env.axil_vif.awaddr <= R_IRQ_ENABLE;
    do @(negedge env.tb.clk); while (env.axil_vif.awready !== 1'b1);
    @(posedge env.tb.clk);
    env.axil_vif.awvalid <= 1'b0;
    storm_stop = 1'b1;
    reset_during(env, "sys_init_first_access", 6 + $urandom_range(0, 6), 1'b0, 1'b0);
    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent = 100;
    env.mem.b_delay_percent = 0;
    check_reset_state(env, "sys_init_first_access");

    lmk_check(bready_first === 1'b1, $sformatf("m_axi_bready %b in the first cycle out of reset, the records section wants it high from there",
                                             bready_first));
    first_record_after_reset(env, "sys_init_first_access", 32'h0020_0000);
    // The address taken before the reset is gone, so data alone gets no response until an address
    // comes, and the write goes to that address. This comes last, as a slave that never answers
    // would stop the rest of the test.
    begin
      bit [31:0] value = $urandom;
      int unsigned early = 0;
      longint unsigned aw_cycle;
      longint unsigned limit;
      env.axil_vif.wvalid <= 1'b1;
      env.axil_vif.wdata <= value;
      env.axil_vif.wstrb <= 4'hF;
      env.axil_vif.bready <= 1'b1;
      repeat (50) begin
        @(negedge env.tb.clk);
        if (env.axil_vif.bvalid === 1'b1) early++;
        if (env.axil_vif.wready === 1'b1) begin
          @(posedge env.tb.clk);
          env.axil_vif.wvalid <= 1'b0;
        end
      end
      lmk_check(early == 0, "write response to data without an address after the reset");
      env.axil_vif.awvalid <= 1'b1;
      env.axil_vif.awaddr <= R_RATE_STEPS;
      // AWVALID rises on this falling edge, and a ready slave takes it on the next rising one
      while (env.axil_vif.awready !== 1'b1) @(negedge env.tb.clk);
      @(posedge env.tb.clk);
      env.axil_vif.awvalid <= 1'b0;
      aw_cycle = env.cycle();
      if (env.axil_vif.wvalid === 1'b1) begin
        do @(negedge env.tb.clk); while (env.axil_vif.wready !== 1'b1);
        @(posedge env.tb.clk);
        env.axil_vif.wvalid <= 1'b0;
      end
      limit = env.cycle() + 200;
      do @(negedge env.tb.clk); while (env.axil_vif.bvalid !== 1'b1 && env.cycle() < limit);
      if (env.axil_vif.bvalid !== 1'b1) begin
        lmk_fail($sformatf("no write response within 200 cycles of the address of a write whose data came first (address taken in cycle %0d)",
                           aw_cycle));
      end else begin
        lmk_check(env.axil_vif.bresp == RESP_OKAY, "write with its data ahead of its address refused");
        @(posedge env.tb.clk);
        env.axil_vif.bready <= 1'b0;
        expect_read(env, R_RATE_STEPS, value, "RATE_STEPS written with its data ahead of its address");
        expect_read(env, R_IRQ_ENABLE, 0, "IRQ_ENABLE, whose address was taken before the reset");
      end
    end
    report(env, "sys_init_first_access", start);
  endtask

  // RECORD TESTS

  // Toggle both event pins count times, one edge per input every gap cycles
  static task event_traffic(lmk_env env, int unsigned count, int unsigned gap);
    repeat (count) begin
      @(posedge env.tb.clk);
      env.tb.events <= ~env.tb.events;
      env.wait_cycles(gap - 1);
    end
  endtask

  static task wait_idle(lmk_env env, int unsigned cycles);
    bit [31:0] status;
    bit [1:0] resp;
    longint unsigned limit = env.cycle() + 64'(cycles);
    do begin
      env.wait_cycles(50);
      env.axil.read(R_REC_STATUS, status, resp);
    end while (!status[1] && env.cycle() < limit);
    lmk_check(status[1], "record writer not idle");
  endtask

  static task sys_ring_full(lmk_env env);
    longint unsigned start;
    lmk_record recs[$];
    bit [31:0] drops;
    bit [31:0] next_seq;
    bit [1:0] resp;
    int unsigned created;

    env.max_cycles = 400_000;
    bring_up(env);
    start = env.cycle();
    env.host.setup_ring(32'h0020_0000, 4);
    expect_write(env, R_IRQ_ENABLE, 32'h1000, RESP_OKAY, "IRQ_ENABLE REC_DROP");
    expect_write(env, R_EVENT_CTRL, 32'hF3, RESP_OKAY, "EVENT_CTRL both edges");

    // 200 edges on each input into a ring of 4 entries and a FIFO of 128
    event_traffic(env, 100, 16);
    env.wait_cycles(200);
    env.axil.read(R_REC_NEXT_SEQ, next_seq, resp);
    created = next_seq;
    lmk_check(created == 200, $sformatf("%0d records created from 200 edges", created));
    env.axil.read(R_REC_DROPS + 16'(4 * REC_EVENT), drops, resp);
    lmk_check(drops == created - 131, $sformatf("EVENT drops %0d, expected %0d", drops, created - 131));
    for (int t = 0; t < REC_TYPES; t++)
      if (t != int'(REC_EVENT)) expect_read(env, R_REC_DROPS + 16'(4 * t), 0, $sformatf("drops of type %0d", t));
    expect_read(env, R_REC_WR_INDEX, 3, "REC_WR_INDEX of a full ring");
    lmk_check(env.tb.irq[3], "error line low after drops");
    expect_read(env, R_IRQ_STATUS, 32'h1005, "IRQ_STATUS after drops");

    // Drain: records 0 to 130 in order, then the gap
    repeat (80) begin
      env.host.drain(recs);
      env.wait_cycles(100);
    end
    event_traffic(env, 4, 16);
    repeat (10) begin
      env.wait_cycles(100);
      env.host.drain(recs);
    end
    lmk_check(recs.size() == 131 + 8, $sformatf("%0d records read, expected %0d", recs.size(), 131 + 8));
    foreach (recs[k]) begin
      bit [31:0] want = (k < 131) ? k : created + (k - 131);
      lmk_check(recs[k].seq == want && recs[k].type_ == REC_EVENT && recs[k].slot == 8'hFF,
                $sformatf("record %0d: %s, expected EVENT seq %0d", k, recs[k].sprint(), want));
      if (k > 0 && k < 131)
        lmk_check(recs[k].aux != recs[k-1].aux, $sformatf("record %0d: inputs do not alternate", k));
    end
    report(env, "sys_ring_full", start);
  endtask

  static task sys_axi_error(lmk_env env);
    longint unsigned start;
    lmk_record recs[$];
    bit [31:0] data;
    bit [31:0] drops;
    bit [1:0] resp;
    int unsigned first_burst;
    int unsigned okay_before;
    int unsigned issued;

    env.max_cycles = 400_000;
    bring_up(env);
    start = env.cycle();
    env.host.setup_ring(32'h0030_0000, 64);
    expect_write(env, R_IRQ_ENABLE, 32'h0800, RESP_OKAY, "IRQ_ENABLE AXI_ERROR");
    expect_write(env, R_EVENT_CTRL, 32'hF3, RESP_OKAY, "EVENT_CTRL");

    // Late responses so several bursts are in flight when the error arrives
    env.mem.b_delay_percent = 100;
    env.mem.b_delay_max = 40;
    first_burst = env.mem.bursts;
    env.mem.inject_error(first_burst + 5, 2'b10);
    event_traffic(env, 20, 8);
    env.wait_cycles(400);

    // Stopped, sticky, index frozen at the OKAY responses before the error
    okay_before = 0;
    foreach (env.mem.done[k]) begin
      if (env.mem.done[k].number < first_burst) continue;
      if (env.mem.done[k].resp != 0) break;
      okay_before++;
    end
    lmk_check(okay_before == 5, $sformatf("%0d OKAY responses before the error", okay_before));
    expect_read(env, R_REC_WR_INDEX, okay_before, "REC_WR_INDEX after the error");
    expect_read(env, R_REC_STATUS, 32'h3, "REC_STATUS stopped and idle");
    env.axil.read(R_STATUS, data, resp);
    lmk_check(data[1], "STATUS.rec_stopped clear after an error response");
    lmk_check(env.tb.irq[3], "error line low after an error response");
    env.axil.read(R_IRQ_STATUS, data, resp);
    lmk_check(data[11], "IRQ_STATUS.AXI_ERROR clear");
    lmk_check(env.mem.bursts - first_burst <= okay_before + 4,
              $sformatf("%0d bursts issued, more than four past the error", env.mem.bursts - first_burst));
    event_traffic(env, 4, 8);
    env.wait_cycles(200);
    expect_read(env, R_REC_WR_INDEX, okay_before, "REC_WR_INDEX while stopped");
    env.host.drain(recs);

    // Restart with more responses late
    issued = env.mem.bursts - first_burst;
    env.axil.write(R_IRQ_STATUS, 32'h0800, resp);
    env.axil.read(R_IRQ_STATUS, data, resp);
    lmk_check(!data[11], "IRQ_STATUS.AXI_ERROR not cleared");
    env.host.rd_index = 0;
    env.host.write(R_REC_RD_INDEX, 0);
    env.host.write(R_REC_CTRL, 32'h3);
    env.mem.b_delay_percent = 0;
    env.wait_cycles(500);
    expect_read(env, R_REC_STATUS, 32'h2, "REC_STATUS after restart");
    env.host.drain(recs);
    env.axil.read(R_REC_DROPS + 16'(4 * REC_EVENT), drops, resp);
    env.axil.read(R_REC_NEXT_SEQ, data, resp);
    lmk_check(data == 48, $sformatf("REC_NEXT_SEQ %0d after 48 edges", data));
    lmk_check(recs.size() + drops == data, $sformatf("%0d records read and %0d dropped of %0d",
                                                     recs.size(), drops, data));
    lmk_check(drops == issued - okay_before, $sformatf("%0d records dropped, expected %0d issued less %0d",
                                                       drops, issued, okay_before));
    check_order(recs, "after restart");
    for (int k = okay_before; k < recs.size(); k++)
      lmk_check(recs[k].seq == issued + k - okay_before,
                $sformatf("record %0d after restart has seq %0d, expected %0d", k, recs[k].seq,
                          issued + k - okay_before));
    for (int k = 0; k < okay_before && k < recs.size(); k++)
      lmk_check(recs[k].seq == k, $sformatf("record %0d before the error has seq %0d", k, recs[k].seq));
    report(env, "sys_axi_error", start);
  endtask

  static task sys_axi_backpressure(lmk_env env);
    longint unsigned start;
    lmk_record recs[$];
    bit [31:0] data;
    bit [1:0] resp;

    env.max_cycles = 600_000;
    bring_up(env);
    start = env.cycle();
    env.host.setup_ring(32'h0040_0FC0, 10);
    expect_write(env, R_EVENT_CTRL, 32'hF3, RESP_OKAY, "EVENT_CTRL");
    env.mem.aw_ready_percent = 25;
    env.mem.w_ready_percent = 40;
    env.mem.b_delay_percent = 50;
    env.mem.b_delay_max = 30;
    env.mem.b_hold_percent = 30;
    env.axil.delay_percent = 50;
    env.axil.valid_delay_max = 4;
    env.axil.ready_delay_max = 4;
    fork
      event_traffic(env, 60, 40);
      repeat (60) begin
        env.wait_cycles(30);
        env.host.drain(recs);
      end
    join
    env.wait_cycles(2000);
    env.host.drain(recs);
    lmk_check(recs.size() == 120, $sformatf("%0d records of 120", recs.size()));
    foreach (recs[k]) begin
      lmk_check(recs[k].seq == k && recs[k].type_ == REC_EVENT,
                $sformatf("record %0d: %s", k, recs[k].sprint()));
      lmk_check(recs[k].flags[0] == ((k / 2) % 2 == 0), $sformatf("record %0d edge flag %0d", k,
                                                                    recs[k].flags[0]));
    end
    for (int t = 0; t < REC_TYPES; t++)
      expect_read(env, R_REC_DROPS + 16'(4 * t), 0, $sformatf("drops of type %0d under backpressure", t));
    lmk_check(env.mem.max_outstanding <= 4, $sformatf("%0d bursts outstanding", env.mem.max_outstanding));
    $display("bursts %0d, most outstanding %0d", env.mem.bursts, env.mem.max_outstanding);
    report(env, "sys_axi_backpressure", start);
  endtask

  static task sys_irq_coalesce(lmk_env env);
    longint unsigned start;
    longint unsigned published;
    longint unsigned rise;
    int unsigned count_before;
    bit [31:0] data;
    bit [1:0] resp;

    env.max_cycles = 300_000;
    bring_up(env);
    start = env.cycle();
    env.host.setup_ring(32'h0050_0000, 64, 4, 0);
    expect_write(env, R_IRQ_ENABLE, 32'h1, RESP_OKAY, "IRQ_ENABLE REC");
    expect_write(env, R_EVENT_CTRL, 32'h51, RESP_OKAY, "EVENT_CTRL input 0 rising");

    // By count: three records raise nothing, the fourth does
    count_before = env.mem.responses;
    for (int k = 0; k < 3; k++) begin
      event_level(env, 0, 1'b1);
      env.wait_cycles(20);
      event_level(env, 0, 1'b0);
      env.wait_cycles(20);
    end
    env.wait_cycles(500);
    lmk_check(env.mem.responses - count_before == 3, "three records not written");
    lmk_check(!env.tb.irq[0], "record line high after three of four records");
    fork
      begin
        event_level(env, 0, 1'b1);
        env.wait_cycles(20);
        event_level(env, 0, 1'b0);
      end
      begin
        @(posedge env.tb.clk iff env.tb.irq[0]);
        rise = env.cycle();
      end
    join
    published = env.mem.done[$].b_cycle;
    lmk_check(rise == published + 3, $sformatf("record line rose in cycle %0d, fourth record published in %0d, expected %0d", rise, published,
                                               published + 3));
    env.axil.read(R_IRQ_STATUS, data, resp);
    lmk_check(data[0], "IRQ_STATUS.REC clear");
    env.host.write(R_IRQ_STATUS, 32'h1);
    env.wait_cycles(3);
    lmk_check(!env.tb.irq[0], "record line high after clearing");

    // By timeout: one record of a count of 100
    env.host.write(R_REC_COAL_COUNT, 100);
    env.host.write(R_REC_COAL_TIMEOUT, 500);
    fork
      begin
        event_level(env, 0, 1'b1);
        env.wait_cycles(20);
        event_level(env, 0, 1'b0);
      end
      begin
        @(posedge env.tb.clk iff env.tb.irq[0]);
        rise = env.cycle();
      end
    join
    published = env.mem.done[$].b_cycle;
    lmk_check(rise == published + 503, $sformatf("record line rose in cycle %0d, record published in %0d, expected %0d", rise, published, published + 503));
    env.host.write(R_IRQ_STATUS, 32'h1);

    // Line masked by IRQ_ENABLE, status still set
    env.host.write(R_IRQ_ENABLE, 32'h0);
    event_level(env, 0, 1'b1);
    env.wait_cycles(700);
    lmk_check(!env.tb.irq[0], "record line high while disabled");
    env.axil.read(R_IRQ_STATUS, data, resp);
    lmk_check(data[0], "IRQ_STATUS.REC clear while the line is disabled");
    env.host.write(R_IRQ_ENABLE, 32'h1);
    env.wait_cycles(2);
    lmk_check(env.tb.irq[0], "record line low after enabling a set status bit");
    expect_read(env, R_IRQ_LINES, 32'h1, "IRQ_LINES");
    report(env, "sys_irq_coalesce", start);
  endtask

  // TIMEBASE TESTS
  static task sys_pps(lmk_env env);
    lmk_strobe_log log = new();
    longint unsigned start;
    longint unsigned edge_time;
    longint unsigned period = 1000;
    int unsigned width = 37;
    int unsigned pulses;
    int unsigned bad;

    env.max_cycles = 200_000;
    bring_up(env, log);
    start = env.cycle();
    env.wait_cycles(10);
    edge_time = log.cycle_time(env.cycle()) + 2001;
    env.host.write(R_PPS_TIME_LO, edge_time[31:0]);
    env.host.write(R_PPS_TIME_HI, edge_time[63:32]);
    env.host.write(R_PPS_WIDTH, width);
    env.host.write(R_PPS_PERIOD_LO, 32'(period));
    env.host.write(R_PPS_PERIOD_HI, 0);
    env.host.write(R_PPS_CTRL, 1);

    // pps_o is high in the cycles of cycle time E + 1 to E + width
    repeat (5200) begin
      longint unsigned t;
      bit want;
      @(posedge env.tb.clk);
      t = log.cycle_time(env.cycle());
      want = 1'b0;
      if (t > edge_time) want = ((t - edge_time - 1) % period) < 64'(width);
      if (env.tb.pps && !want || !env.tb.pps && want) bad++;
      if (env.tb.pps && !want && bad < 5)
        $display("pps_o high at cycle time %0d", t);
      if (!env.tb.pps && want && bad < 5)
        $display("pps_o low at cycle time %0d", t);
      if (want && ((t - edge_time - 1) % period) == 0) pulses++;
    end
    lmk_check(bad == 0, $sformatf("pps_o wrong in %0d cycles (edge %0d, width %0d, period %0d)", bad,
                                  edge_time, width, period));
    lmk_check(pulses >= 3, "fewer than three PPS pulses checked");

    // Width 0 gives no pulse, disable holds the output low
    env.host.write(R_PPS_WIDTH, 0);
    env.wait_cycles(100);
    repeat (2100) begin
      @(posedge env.tb.clk);
      lmk_check(!env.tb.pps, "pps_o high with a width of 0");
    end
    env.host.write(R_PPS_CTRL, 0);
    env.wait_cycles(2);
    lmk_check(!env.tb.pps, "pps_o high after disable");

    // An edge while the pulse is high restarts the width, so the output stays high
    edge_time = log.cycle_time(env.cycle()) + 401;
    env.host.write(R_PPS_TIME_LO, edge_time[31:0]);
    env.host.write(R_PPS_TIME_HI, edge_time[63:32]);
    env.host.write(R_PPS_WIDTH, 1500);
    env.host.write(R_PPS_CTRL, 1);
    bad = 0;
    repeat (4000) begin
      longint unsigned t;
      @(posedge env.tb.clk);
      t = log.cycle_time(env.cycle());
      if (env.tb.pps != (t > edge_time)) bad++;
    end
    lmk_check(bad == 0, $sformatf("pps_o wrong in %0d cycles with the width above the period", bad));
    env.host.write(R_PPS_WIDTH, 5000);
    env.host.write(R_PPS_CTRL, 0);
    env.wait_cycles(2);
    repeat (2100) begin
      @(posedge env.tb.clk);
      lmk_check(!env.tb.pps, "pps_o high while disabled");
    end
    report(env, "sys_pps", start);
  endtask

  static task sys_tic(lmk_env env);
    lmk_strobe_log log = new();
    longint unsigned start;
    lmk_record recs[$];
    lmk_record tics[$];
    lmk_record errors[$];
    longint unsigned want_t[$];
    bit [1:0] want_flags[$];
    longint unsigned n;
    longint unsigned first;
    bit [31:0] data;
    bit [1:0] resp;

    env.max_cycles = 600_000;
    bring_up(env, log);
    start = env.cycle();
    env.host.setup_ring(32'h0060_0000, 64);
    env.host.write(R_IRQ_ENABLE, 32'h2002);

    // Software TICs from every strobe phase
    for (int k = 0; k < 4; k++) begin
      env.wait_cycles(k);
      env.host.write(R_TIC_CTRL, 32'h2);
      n = log.sample_count(env.axil.last_b_cycle);
      want_t.push_back(4 * ((n + 8 + 3) / 4));
      want_flags.push_back(2'b10);
      env.wait_cycles(1700);
    end
    expect_read(env, R_TIC_NUMBER, 4, "TIC_NUMBER after four software TICs");
    env.axil.read(R_IRQ_STATUS, data, resp);
    lmk_check(data[1], "IRQ_STATUS.TIC clear after a TIC closed");
    lmk_check(env.tb.irq[1], "line 1 low after a TIC closed");
    env.host.write(R_IRQ_STATUS, 32'h2);

    // Periodic TICs, with a software request while the second is open
    first = 4 * ((log.sample_count(env.cycle()) + 3000) / 4) + 2;
    env.host.write(R_TIC_PERIOD, 40002);
    expect_read(env, R_TIC_PERIOD, 40000, "TIC_PERIOD low bits");
    env.host.write(R_TIC_FIRST_LO, first[31:0]);
    env.host.write(R_TIC_FIRST_HI, first[63:32]);
    first = first & ~64'd3;
    env.host.write(R_TIC_CTRL, 32'h1);
    for (int k = 0; k < 3; k++) begin
      want_t.push_back(first + 40000 * k);
      want_flags.push_back(2'b01);
    end
    while (log.sample_count(env.cycle()) < first + 40000 + 100) env.wait_cycles(100);
    env.host.write(R_TIC_CTRL, 32'h3);
    while (log.sample_count(env.cycle()) < first + 80000 + 1000) env.wait_cycles(200);
    env.host.write(R_TIC_CTRL, 32'h0);
    env.wait_cycles(100);
    env.host.drain(recs);

    foreach (recs[k]) begin
      if (recs[k].type_ == REC_TIC) tics.push_back(recs[k]);
      else if (recs[k].type_ == REC_ERROR) errors.push_back(recs[k]);
      else lmk_fail($sformatf("unexpected record %s", recs[k].sprint()));
    end
    check_order(recs, "TIC records");
    lmk_check(tics.size() == 7, $sformatf("%0d TIC records, expected 7", tics.size()));
    foreach (tics[k]) begin
      if (k >= want_t.size()) break;
      lmk_check(tics[k].slot == 8'hFF && 32'(tics[k].aux) == k + 1 && tics[k].time_ == want_t[k][47:0] &&
                tics[k].word64(0) == want_t[k] && tics[k].flags == 16'(want_flags[k]),
                $sformatf("TIC %0d: %s, expected T %0d flags %b", k + 1, tics[k].sprint(), want_t[k],
                          want_flags[k]));
      for (int w = 2; w < 6; w++)
        lmk_check(tics[k].word[w] == 0, $sformatf("TIC %0d mask word %0d is %h", k + 1, w, tics[k].word[w]));
      lmk_check(tics[k].word[6][15:0] == ((k >= 5) ? 1 : 0),
                $sformatf("TIC %0d skipped count %0d", k + 1, tics[k].word[6][15:0]));
    end
    lmk_check(errors.size() == 1 && errors[0].aux == ERR_TIC_SKIPPED && errors[0].word[0] == 1,
              $sformatf("%0d error records, expected one TIC_SKIPPED", errors.size()));
    expect_read(env, R_TIC_SKIPPED, 1, "TIC_SKIPPED");
    expect_read(env, R_TIC_NUMBER, 7, "TIC_NUMBER");
    env.axil.read(R_IRQ_STATUS, data, resp);
    lmk_check(data[13] && data[1], $sformatf("IRQ_STATUS %h, expected TIC and TIC_SKIP", data));
    lmk_check(env.tb.irq[3], "line 3 low after a skipped TIC");
    expect_write(env, R_TIC_PERIOD, 39996, RESP_SLVERR, "TIC_PERIOD below the minimum");
    expect_read(env, R_TIC_PERIOD, 40000, "TIC_PERIOD after a refused write");

    // A periodic and a requested TIC due on the same strobe are one TIC
    begin
      lmk_record last[$];
      longint unsigned due;
      due = 4 * ((log.sample_count(env.cycle()) + 1000) / 4);
      env.host.write(R_TIC_FIRST_LO, due[31:0]);
      env.host.write(R_TIC_FIRST_HI, due[63:32]);
      env.host.write(R_TIC_CTRL, 32'h1);
      while (log.sample_count(env.cycle()) < due - 11) @(posedge env.tb.clk);
      env.host.write(R_TIC_CTRL, 32'h3);
      n = log.sample_count(env.axil.last_b_cycle);
      lmk_check(4 * ((n + 8 + 3) / 4) == due,
                $sformatf("request in sample %0d does not fall on the periodic TIC %0d", n, due));
      env.wait_cycles(1700);
      env.host.write(R_TIC_CTRL, 32'h0);
      env.host.drain(last);
      lmk_check(last.size() == 1, $sformatf("%0d records for a coinciding TIC, expected 1", last.size()));
      if (last.size() > 0)
        lmk_check(last[0].type_ == REC_TIC && last[0].aux == 16'd8 && last[0].word64(0) == due &&
                  last[0].flags == 16'h3,
                  $sformatf("coinciding TIC: %s, expected TIC 8 at %0d with flags 3", last[0].sprint(), due));
    end
    report(env, "sys_tic", start);
  endtask

  static task sys_events(lmk_env env);
    lmk_strobe_log log = new();
    longint unsigned start;
    lmk_record recs[$];
    longint unsigned want_tag[2][$];
    bit want_rise[2][$];
    int seen[2];
    bit [31:0] data;
    bit [1:0] resp;

    env.max_cycles = 300_000;
    bring_up(env, log);
    start = env.cycle();
    env.host.setup_ring(32'h0070_0000, 256);
    env.host.write(R_IRQ_ENABLE, 32'h4004);
    env.host.write(R_EVENT_CTRL, 32'h000000B3);   // input 0 both edges, input 1 falling

    // Edges apart, tags are the cycle time of the cycle the pin changed in
    for (int k = 0; k < 12; k++) begin
      int pin = k % 2;
      bit level = env.tb.events[pin];
      longint unsigned changed;
      @(posedge env.tb.clk);
      env.tb.events[pin] <= !level;
      changed = env.cycle() + 1;
      if (pin == 0 || level) begin
        want_tag[pin].push_back(log.cycle_time(changed));
        want_rise[pin].push_back(!level);
      end
      env.wait_cycles(20 + $urandom_range(7));
    end
    env.wait_cycles(200);
    env.host.drain(recs);
    foreach (recs[k]) begin
      int pin = int'(recs[k].aux);
      longint unsigned tag = recs[k].word64(0);
      if (recs[k].type_ != REC_EVENT || pin > 1) begin
        lmk_fail($sformatf("unexpected record %s", recs[k].sprint()));
        continue;
      end
      if (seen[pin] >= want_tag[pin].size()) begin
        lmk_fail($sformatf("extra event record %s", recs[k].sprint()));
        continue;
      end
      lmk_check(tag == want_tag[pin][seen[pin]] && recs[k].flags[0] == want_rise[pin][seen[pin]] &&
                recs[k].time_ == tag[48:1] && recs[k].word[2] == 0,
                $sformatf("event %0d of input %0d: tag %0d flags %h time %0d, expected tag %0d rise %0d",
                          seen[pin], pin, tag, recs[k].flags, recs[k].time_, want_tag[pin][seen[pin]],
                          want_rise[pin][seen[pin]]));
      seen[pin]++;
    end
    lmk_check(seen[0] == 6 && seen[1] == 3, $sformatf("event records %0d and %0d, expected 6 and 3",
                                                      seen[0], seen[1]));
    check_order(recs, "events");

    // Tag queue limit: an edge on each input every second cycle outruns the record intake, and
    // both inputs miss in the same cycles
    env.host.write(R_EVENT_CTRL, 32'h000000F3);
    begin
      int unsigned missed;
      int unsigned missed_input[2];
      int unsigned events;
      int unsigned pulses;
      int unsigned errors;
      longint unsigned storm_sample;
      longint unsigned drain_sample;
      longint unsigned event_time;
      longint unsigned error_time;
      lmk_record extra[$];
      storm_sample = log.sample_count(env.cycle());
      for (int k = 0; k < 20; k++) begin
        @(posedge env.tb.clk);
        env.tb.events <= ~env.tb.events;
        env.wait_cycles(1);
      end
      repeat (4) begin
        env.wait_cycles(100);
        env.host.drain(extra);
      end
      drain_sample = log.sample_count(env.cycle());
      env.axil.read(R_EVENT0_MISSED, data, resp);
      missed_input[0] = data;
      env.axil.read(R_EVENT1_MISSED, data, resp);
      missed_input[1] = data;
      missed = missed_input[0] + missed_input[1];

      // An error record carries the sample counter of the cycle the intake raised it, so it is
      // no earlier than the tag of any event record numbered before it
      event_time = storm_sample;
      error_time = storm_sample;
      foreach (extra[k]) begin
        if (extra[k].type_ == REC_EVENT) begin
          events++;
          if (64'(extra[k].time_) > event_time) event_time = 64'(extra[k].time_);
        end else if (extra[k].type_ == REC_ERROR && extra[k].aux == ERR_EVENT_MISSED) begin
          errors++;
          pulses += extra[k].word[0];
          lmk_check(64'(extra[k].time_) >= event_time && 64'(extra[k].time_) >= error_time &&
                    64'(extra[k].time_) <= drain_sample,
                    $sformatf("error record time %0d, expected from %0d (last event tag or error) to %0d",
                              extra[k].time_, (event_time > error_time) ? event_time : error_time,
                              drain_sample));
          error_time = 64'(extra[k].time_);
        end else begin
          lmk_fail($sformatf("unexpected record %s", extra[k].sprint()));
        end
      end
      check_order(extra, "events at the queue limit");
      lmk_check(events + missed == 40, $sformatf("%0d event records and %0d missed of 40 edges", events,
                                                 missed));
      lmk_check(missed_input[0] > 0 && missed_input[1] > 0,
                $sformatf("missed %0d and %0d events with edges every cycle", missed_input[0],
                          missed_input[1]));
      lmk_check(errors > 0 && pulses == missed,
                $sformatf("%0d error records count %0d missed events of %0d", errors, pulses, missed));
      $display("edges every cycle: %0d records, %0d missed, %0d in %0d error records", events, missed,
               pulses, errors);
    end
    env.axil.read(R_IRQ_STATUS, data, resp);
    lmk_check(data[14] && env.tb.irq[3], $sformatf("IRQ_STATUS %h, EVENT_MISS or line 3 clear", data));
    env.axil.read(R_IRQ_STATUS, data, resp);
    lmk_check(data[2], "IRQ_STATUS.EVENT clear");
    report(env, "sys_events", start);
  endtask

  static task sys_strobe_mismatch(lmk_env env);
    longint unsigned start;
    bit [31:0] data;
    bit [1:0] resp;

    env.max_cycles = 200_000;
    bring_up(env);
    start = env.cycle();
    env.host.write(R_IRQ_ENABLE, 32'h0100);
    env.host.write(R_FE_CTRL, 32'h0F);
    env.wait_cycles(50);
    expect_read(env, R_STROBE_ERR, 0, "STROBE_ERR with matching strobes");
    lmk_check(!env.tb.irq[3], "error line high with matching strobes");

    // Antenna 2 one cycle late
    env.fe.late_antenna = 2;
    env.wait_cycles(20);
    env.fe.late_antenna = -1;
    env.wait_cycles(10);
    expect_read(env, R_STROBE_ERR, 32'h4, "STROBE_ERR after antenna 2 ran late");
    env.axil.read(R_IRQ_STATUS, data, resp);
    lmk_check(data[8], $sformatf("IRQ_STATUS %h without STROBE", data));
    lmk_check(env.tb.irq[3], "error line low after a strobe mismatch");
    env.host.write(R_STROBE_ERR, 32'h4);
    expect_write(env, R_IRQ_STATUS, 32'h0100, RESP_OKAY, "W1C with lane 1 off", 4'b1101);
    env.axil.read(R_IRQ_STATUS, data, resp);
    lmk_check(data[8], "IRQ_STATUS.STROBE cleared through a lane whose strobe was low");
    expect_write(env, R_IRQ_STATUS, 32'h0100, RESP_OKAY, "W1C with lane 1 on", 4'b0010);
    env.wait_cycles(5);
    expect_read(env, R_STROBE_ERR, 0, "STROBE_ERR after clearing");
    lmk_check(!env.tb.irq[3], "error line high after clearing");

    // Disabled antenna is not checked
    env.host.write(R_FE_CTRL, 32'h0B);
    env.fe.late_antenna = 2;
    env.wait_cycles(20);
    env.fe.late_antenna = -1;
    expect_read(env, R_STROBE_ERR, 0, "STROBE_ERR of a disabled antenna");

    // Master on antenna 1 with antenna 0 late
    env.host.write(R_FE_CTRL, 32'h1F);
    env.fe.late_antenna = 0;
    env.wait_cycles(20);
    env.fe.late_antenna = -1;
    expect_read(env, R_STROBE_ERR, 32'h1, "STROBE_ERR of antenna 0 against master 1");

    // Strobe stuck high for 70 cycles: the next GLONASS block completes inside a running round and
    // waits for the next one, so no block is passed over and no overrun is counted
    begin
      bit [31:0] overruns;
      env.host.write(R_STROBE_ERR, 32'hF);
      env.host.write(R_IRQ_STATUS, 32'h7F7F);
      env.host.write(R_IRQ_ENABLE, 32'h0200);
      env.axil.read(R_RING_OVERRUNS, overruns, resp);
      lmk_check(overruns == 0, $sformatf("RING_OVERRUNS %0d before the stuck strobe", overruns));
      env.fe.stick(70);
      env.wait_cycles(1200);
      env.axil.read(R_RING_OVERRUNS, overruns, resp);
      lmk_check(overruns == 0, $sformatf("%0d ring overruns after one 70-cycle stuck strobe", overruns));
      env.axil.read(R_IRQ_STATUS, data, resp);
      lmk_check(!data[9] && !env.tb.irq[3], $sformatf("IRQ_STATUS %h, OVERRUN or line 3 set", data));
      expect_read(env, R_STROBE_ERR, 0, "STROBE_ERR after a stuck strobe on all antennas");
      $display("stuck strobe: %0d ring overruns", overruns);
    end
    report(env, "sys_strobe_mismatch", start);
  endtask

  static task sys_random_start(lmk_env env);
    lmk_reg_entry regs[$];
    longint unsigned start;
    bit [31:0] data;
    bit [1:0] resp;

    env.max_cycles = 300_000;
    start = env.cycle();
    bring_up(env);
    register_table(regs);
    foreach (regs[k]) begin
      env.axil.read(regs[k].addr, data, resp);
      lmk_check(resp == RESP_OKAY, $sformatf("%s: read answered %0d", regs[k].name, resp));
      if (regs[k].check)
        lmk_check(data == regs[k].reset, $sformatf("%s: %h after reset from a random state, expected %h",
                                                   regs[k].name, data, regs[k].reset));
    end
    for (int s = 0; s < 48; s++) begin
      bit [63:0] value;
      for (int w = 0; w < 8; w++) begin
        env.host.read_word(s, w, value);
        lmk_check(value == 0, $sformatf("slot %0d word %0d %h after init", s, w, value));
      end
      expect_read(env, env.host.slot_addr(s, 32'h44), 0, "slot STATUS after random start");
    end
    env.wait_cycles(2000);
    lmk_check(env.mem.bursts == 0, "record bursts after a random start");
    lmk_check(env.tb.irq == 0 && !env.tb.pps, "interrupt or PPS after a random start");
    report(env, "sys_random_start", start);
  endtask

  // SLOT WINDOW
  // A writer and a reader run at once on different slots, with BREADY and RREADY high, so each
  // slot request queues behind the last one at the scheduler
  static task sys_slot_window_b2b(lmk_env env);
    longint unsigned start;
    bit [63:0] image[48][5];
    int unsigned writes;
    int unsigned reads;

    env.max_cycles = 1_500_000;
    bring_up(env);
    start = env.cycle();
    for (int s = 0; s < 48; s++)
      for (int w = 0; w < 5; w++) begin
        image[s][w] = {$urandom(), $urandom()};
        env.host.write_word(s, w, image[s][w]);
        lmk_check(env.host.last_resp == RESP_OKAY,
                  $sformatf("slot %0d word %0d write answered %0d", s, w, env.host.last_resp));
      end

    fork
      // Writer on slots 0 to 23
      repeat (600) begin
        int unsigned s = $urandom_range(23);
        int unsigned w = $urandom_range(4);
        bit [31:0] value = $urandom();
        bit [1:0] resp;
        bit half = $urandom_range(1);
        env.axil.write(env.host.slot_addr(s, 8 * w + 4 * half), value, resp);
        lmk_check(resp == RESP_OKAY, $sformatf("slot %0d word %0d write answered %0d", s, w, resp));
        if (half) image[s][w][63:32] = value;
        else image[s][w][31:0] = value;
        writes++;
      end
      // Reader on slots 24 to 47, which nothing writes now
      repeat (600) begin
        int unsigned s = 24 + $urandom_range(23);
        int unsigned w = $urandom_range(4);
        bit half = $urandom_range(1);
        bit [31:0] data;
        bit [1:0] resp;
        env.axil.read(env.host.slot_addr(s, 8 * w + 4 * half), data, resp);
        lmk_check(resp == RESP_OKAY && data == image[s][w][32 * half +: 32],
                  $sformatf("slot %0d word %0d half %0d read %h resp %0d, expected %h", s, w, half,
                            data, resp, image[s][w][32 * half +: 32]));
        reads++;
      end
    join

    // Back-to-back read after write of the same word
    for (int s = 0; s < 48; s++)
      for (int w = 0; w < 5; w++) begin
        bit [63:0] value;
        env.host.read_word(s, w, value);
        lmk_check(env.host.last_resp == RESP_OKAY && value == image[s][w],
                  $sformatf("slot %0d word %0d reads %h, expected %h", s, w, value, image[s][w]));
      end
    $display("slot window: %0d writes and %0d reads overlapped", writes, reads);
    report(env, "sys_slot_window_b2b", start);
  endtask

  // IRQ SET AND CLEAR
  // The event pulse comes a fixed number of cycles after the pin change. It is measured from the
  // line first, and then a W1C of EVENT is swept across it.
  // WORDS OF THE LOOPS AND BIT SYNCHRONIZATION
  // Both units clear their per-slot state before the register block accepts an access. Loop
  // words 0 to 7 answer OKAY to reads and writes, and words 1 to 7 keep their value after a write
  // in a fresh slot. Bit synchronization words are read-only.
  static task sys_slot_unit_words(lmk_env env);
    longint unsigned start;
    bit [31:0] data;
    bit [31:0] again;
    bit [1:0] resp;
    int slots[4] = '{0, 17, 30, 47};

    env.max_cycles = 200_000;
    bring_up(env);
    start = env.cycle();
    foreach (slots[k]) begin
      int s = slots[k];
      for (int w = 0; w < 8; w++) begin
        bit [15:0] addr = env.host.slot_addr(s, 32'(R_SLOT_LOOP) + 4 * w);
        env.axil.read(addr, data, resp);
        lmk_check(resp == RESP_OKAY, $sformatf("slot %0d loop word %0d read answered %0d", s, w, resp));
        lmk_check(env.axil.last_r_cycle >= env.axil.last_ar_cycle + 4,
                  $sformatf("slot %0d loop word %0d answered %0d cycles after AR, before a unit response could arrive",
                            s, w, env.axil.last_r_cycle - env.axil.last_ar_cycle));
        // Word 7 counts refused commits and clears on any write, so it reads 0 here either way.
        // Bit 0 of word 6 (LOOP_AID ENABLE) is the one writable bit, and is put back after.
        if (w >= 1) begin
          bit [31:0] writable = (w == 6) ? 32'h1 : 32'h0;
          expect_write(env, addr, ~data, RESP_OKAY, $sformatf("slot %0d read-only loop word %0d", s, w));
          env.axil.read(addr, again, resp);
          lmk_check(resp == RESP_OKAY && again == ((data & ~writable) | (~data & writable)),
                    $sformatf("slot %0d loop word %0d reads %h after a write, before %h", s, w, again, data));
          if (w == 6) expect_write(env, addr, data, RESP_OKAY, $sformatf("slot %0d LOOP_AID back", s));
        end
      end
      for (int w = 0; w < 4; w++) begin
        bit [15:0] addr = env.host.slot_addr(s, 32'(R_SLOT_BSYNC) + 4 * w);
        env.axil.read(addr, data, resp);
        lmk_check(resp == RESP_OKAY, $sformatf("slot %0d bit sync word %0d read answered %0d", s, w,
                                               resp));
        if (w == 0)
          lmk_check(data == 0, $sformatf("slot %0d bit sync word 0 reads %h after reset", s, data));
        expect_write(env, addr, 32'h1, RESP_SLVERR, $sformatf("slot %0d bit sync word %0d", s, w));
      end
    end

    // Back to back across the three owners of a window
    for (int k = 0; k < 30; k++) begin
      int s = $urandom_range(47);
      int pick = $urandom_range(2);
      bit [15:0] offset = (pick == 0) ? 16'h0008 * 16'($urandom_range(7)) :
                          (pick == 1) ? R_SLOT_LOOP + 16'(4 * $urandom_range(7)) :
                                        R_SLOT_BSYNC + 16'(4 * $urandom_range(3));
      env.axil.read(env.host.slot_addr(s, offset), data, resp);
      lmk_check(resp == RESP_OKAY, $sformatf("slot %0d offset %h read answered %0d", s, offset, resp));
    end
    report(env, "sys_slot_unit_words", start);
  endtask

  static task sys_irq_set_clear(lmk_env env);
    longint unsigned start;
    longint unsigned latency;
    int unsigned collisions;
    bit [31:0] data;
    bit [1:0] resp;

    env.max_cycles = 400_000;
    bring_up(env);
    start = env.cycle();
    env.host.write(R_IRQ_ENABLE, 32'h4);
    env.host.write(R_EVENT_CTRL, 32'h51);

    // Calibration, pulse in cycle P shows on line 1 in cycle P + 2
    for (int k = 0; k < 3; k++) begin
      longint unsigned changed;
      longint unsigned rise;
      @(posedge env.tb.clk);
      env.tb.events[0] <= 1'b1;
      changed = env.cycle() + 1;
      do @(posedge env.tb.clk); while (!env.tb.irq[1] && env.cycle() < changed + 200);
      rise = env.cycle();
      lmk_check(env.tb.irq[1], "line 1 did not rise after an event");
      if (k == 0) latency = rise - changed;
      else lmk_check(rise - changed == latency, $sformatf("event latency %0d, before %0d",
                                                           rise - changed, latency));
      env.host.write(R_IRQ_STATUS, 32'h4);
      event_level(env, 0, 1'b0);
      env.wait_cycles(40);
      lmk_check(!env.tb.irq[1], "line 1 high after clearing EVENT");
    end

    // Sweep, a clear executed in cycle e leaves the bit set when e <= P
    for (int s = 0; s < 24; s++) begin
      longint unsigned changed;
      longint unsigned pulse;
      longint unsigned executed;
      bit want;
      fork
        begin
          @(posedge env.tb.clk);
          env.tb.events[0] <= 1'b1;
          changed = env.cycle() + 1;
        end
        begin
          env.wait_cycles(s);
          env.axil.write(R_IRQ_STATUS, 32'h4, resp);
          executed = env.axil.last_b_cycle - 1;
        end
      join
      pulse = changed + latency - 2;
      want = executed <= pulse;
      if (executed == pulse) collisions++;
      env.wait_cycles(30);
      env.axil.read(R_IRQ_STATUS, data, resp);
      lmk_check(data[2] == want && env.tb.irq[1] == want,
                $sformatf("clear %0d cycles after the event pulse: EVENT %0d line %0d, expected %0d",
                          longint'(executed) - longint'(pulse), data[2], env.tb.irq[1], want));
      env.host.write(R_IRQ_STATUS, 32'h4);
      event_level(env, 0, 1'b0);
      env.wait_cycles(40);
    end
    lmk_check(collisions > 0, "no clear met an event pulse");
    $display("set and clear: latency %0d cycles, %0d collisions", latency, collisions);
    report(env, "sys_irq_set_clear", start);
  endtask

  // RESTART WITH A FULL FIFO
  // Responses held back keep four bursts in flight, so the FIFO fills and events drop at the
  // intake while the restart drops the records of the bursts in flight
  static task sys_rec_restart_drop(lmk_env env);
    longint unsigned start;
    lmk_record recs[$];
    bit [31:0] base = 32'h0080_0000;
    bit [31:0] data;
    bit [31:0] created;
    bit [31:0] missed;
    bit [1:0] resp;
    int unsigned edges;
    int unsigned published;
    int unsigned type_published[REC_TYPES];
    int unsigned type_drops[REC_TYPES];
    int unsigned total_drops;
    bit seen[bit [31:0]];
    longint unsigned previous_pulse = 0;

    env.max_cycles = 1_500_000;
    bring_up(env);
    start = env.cycle();
    env.host.setup_ring(base, 512);
    env.host.write(R_EVENT_CTRL, 32'hF3);
    env.mem.b_delay_percent = 100;
    env.mem.b_delay_max = 1500;

    for (int round = 0; round < 4; round++) begin
      longint unsigned pulse;
      longint unsigned restart_end;
      int unsigned in_flight;
      int unsigned okay_before;
      bit in_flight_seq[bit [31:0]];

      storm_stop = 0;
      fork
        while (!storm_stop) begin
          @(posedge env.tb.clk);
          env.tb.events <= ~env.tb.events;
          edges += 2;
          env.wait_cycles(2);
        end
      join_none
      env.wait_cycles(800 + 200 * round);

      // Restart pulse in the BVALID cycle of the REC_CTRL write
      env.host.rd_index = 0;
      env.host.write(R_REC_RD_INDEX, 0);
      env.host.write(R_REC_CTRL, 32'h3);
      pulse = env.axil.last_b_cycle;
      env.wait_cycles(1600 + 200 * round);
      storm_stop = 1;
      env.wait_cycles(10);

      // Bursts answered before the pulse
      okay_before = 0;
      foreach (env.mem.done[k]) begin
        lmk_axi_burst b = env.mem.done[k];
        bit [31:0] seq = b.data[0][63:32];
        bit [7:0] kind = b.data[0][7:0];
        if (b.aw_cycle <= previous_pulse || b.b_cycle >= pulse) continue;
        if (b.resp == 2'b00 && !seen.exists(seq)) begin
          seen[seq] = 1;
          okay_before++;
          published++;
          lmk_check(kind < REC_TYPES, $sformatf("round %0d: burst %0d carries type %0d", round, b.number, kind));
          if (kind < REC_TYPES) type_published[kind]++;
        end
      end

      // Release the writer and read what follows the restart
      env.mem.b_delay_percent = 0;
      env.wait_cycles(2000);
      recs.delete();
      // The FIFO can still hold records after the restart, so drain until the writer is idle
      repeat (40) begin
        bit [31:0] status;
        bit [1:0] status_resp;
        int unsigned count_before;
        count_before = recs.size();
        env.host.drain(recs);
        env.wait_cycles(300);
        env.axil.read(R_REC_STATUS, status, status_resp);
        if (status[1] && recs.size() == count_before) break;
      end

      // Bursts in flight at the pulse, classed once every one of them has its response. A burst
      // that was still waiting for its response at the end of the storm is numbered below the
      // first one issued after the restart, so the burst number does not separate the two groups.
      in_flight = 0;
      restart_end = pulse;
      in_flight_seq.delete();
      foreach (env.mem.done[k]) begin
        lmk_axi_burst b = env.mem.done[k];
        if (b.aw_cycle <= previous_pulse || b.aw_cycle > pulse || b.b_cycle < pulse) continue;
        in_flight++;
        in_flight_seq[b.data[0][63:32]] = 1;
        if (b.b_cycle > restart_end) restart_end = b.b_cycle;
      end
      foreach (env.mem.done[k])
        if (env.mem.done[k].aw_cycle > pulse)
          lmk_check(env.mem.done[k].aw_cycle > restart_end,
                    $sformatf("round %0d: burst %0d issued in cycle %0d, before the last response %0d of the restart",
                              round, env.mem.done[k].number, env.mem.done[k].aw_cycle, restart_end));
      lmk_check(in_flight > 0, $sformatf("round %0d: no burst in flight at the restart", round));
      $display("round %0d: restart in cycle %0d with %0d bursts in flight, %0d published before",
               round, pulse, in_flight, okay_before);

      lmk_check(recs.size() > 0, $sformatf("round %0d: nothing written after the restart", round));
      foreach (recs[k]) begin
        lmk_check(recs[k].index == k % env.host.ring_size,
                  $sformatf("round %0d: record %0d read from entry %0d", round, k, recs[k].index));
        lmk_check(!seen.exists(recs[k].seq), $sformatf("round %0d: seq %0d published twice", round,
                                                       recs[k].seq));
        lmk_check(!in_flight_seq.exists(recs[k].seq),
                  $sformatf("round %0d: seq %0d of a burst in flight at the restart was published",
                            round, recs[k].seq));
        seen[recs[k].seq] = 1;
        published++;
        lmk_check(recs[k].type_ < REC_TYPES, $sformatf("round %0d: record %s of no known type", round,
                                                       recs[k].sprint()));
        if (recs[k].type_ < REC_TYPES) type_published[recs[k].type_]++;
      end
      check_order(recs, "after the restart");
      expect_read(env, R_REC_STATUS, 32'h2, "REC_STATUS after the round");
      env.mem.b_delay_percent = 100;
      previous_pulse = pulse;
    end

    // Every created record is published or counted as dropped of its type
    env.axil.read(R_REC_NEXT_SEQ, created, resp);
    env.axil.read(R_EVENT0_MISSED, missed, resp);
    env.axil.read(R_EVENT1_MISSED, data, resp);
    missed += data;
    for (int t = 0; t < REC_TYPES; t++) begin
      env.axil.read(R_REC_DROPS + 16'(4 * t), data, resp);
      type_drops[t] = data;
      total_drops += data;
    end
    lmk_check(total_drops > 0, "no record dropped");
    lmk_check(created == published + total_drops,
              $sformatf("%0d records created, %0d published and %0d dropped", created, published,
                        total_drops));
    lmk_check(type_published[REC_EVENT] + type_drops[REC_EVENT] == edges - missed,
              $sformatf("EVENT: %0d published and %0d dropped of %0d edges less %0d missed",
                        type_published[REC_EVENT], type_drops[REC_EVENT], edges, missed));
    for (int t = 0; t < REC_TYPES; t++)
      if (t != int'(REC_EVENT) && t != int'(REC_ERROR))
        lmk_check(type_drops[t] == 0 && type_published[t] == 0,
                  $sformatf("type %0d: %0d published, %0d dropped", t, type_published[t], type_drops[t]));

    // Sequence gaps are the drops
    begin
      int unsigned gaps = 0;
      for (bit [31:0] q = 0; q < created; q++) if (!seen.exists(q)) gaps++;
      lmk_check(gaps == total_drops, $sformatf("%0d sequence gaps, %0d drops", gaps, total_drops));
    end
    env.axil.read(R_IRQ_STATUS, data, resp);
    lmk_check(data[12], $sformatf("IRQ_STATUS %h without REC_DROP", data));
    $display("restart: %0d edges, %0d created, %0d published, %0d dropped (EVENT %0d ERROR %0d)",
             edges, created, published, total_drops, type_drops[REC_EVENT], type_drops[REC_ERROR]);
    report(env, "sys_rec_restart_drop", start);
  endtask

`ifndef LMK_NO_TRACK
  // TIC WITH A MISSING SLOT
  // A running GPS slot is disabled after the due strobe of a requested TIC and before the end of
  // the block that holds T
  static task sys_tic_missing_slot(lmk_env env);
    lmk_track_bench bench = new(env, "sys_tic_missing_slot");
    lmk_strobe_log log = new();
    lmk_record recs[$];
    longint start_block;
    longint unsigned start;
    longint unsigned n;
    longint unsigned tic;
    int unsigned slot = 7;
    int unsigned tics;
    bit [1:0] resp;

    env.max_cycles = 400_000;
    void'(bench.add_gps(4, 0.0, 0.0));
    bench.setup();
    env.fe.add_listener(log);
    start = env.cycle();
    start_block = bench.block_ahead(BAND_GPS, 8);
    bench.arm_slot(slot, bench.from_truth(0, 0, start_block, 1));
    while (env.fe.strobes < 64'(start_block) * BLOCK_LEN * 4 + 4000) env.wait_cycles(200);

    env.host.write(R_TIC_CTRL, 32'h2);
    n = log.sample_count(env.axil.last_b_cycle);
    tic = 4 * ((n + 8 + 3) / 4);
    while (log.sample_count(env.cycle()) < tic + 4) @(posedge env.tb.clk);
    env.host.disable_slot(slot, resp);
    lmk_check(resp == RESP_OKAY, $sformatf("disable of running slot %0d answered %0d", slot, resp));
    env.wait_cycles(3000);
    env.host.drain(recs);

    foreach (recs[k]) begin
      if (recs[k].type_ == REC_MEAS && recs[k].slot == slot && recs[k].time_ == tic[47:0])
        lmk_fail($sformatf("slot %0d latched T %0d after it was disabled: %s", slot, tic, recs[k].sprint()));
      if (recs[k].type_ != REC_TIC) continue;
      tics++;
      lmk_check(recs[k].word64(0) == tic, $sformatf("TIC record %s, expected T %0d", recs[k].sprint(), tic));
      lmk_check(recs[k].word[4] == (32'h1 << slot) && recs[k].word[5] == 0,
                $sformatf("expected mask %h %h, expected slot %0d alone", recs[k].word[5], recs[k].word[4], slot));
      lmk_check(recs[k].word[2] == 0 && recs[k].word[3] == 0,
                $sformatf("latched mask %h %h with slot %0d disabled", recs[k].word[3], recs[k].word[2], slot));
    end
    lmk_check(tics == 1, $sformatf("%0d TIC records, expected 1", tics));
    report(env, "sys_tic_missing_slot", start);
  endtask

  // ALL RECORD SOURCES AT ONCE
  // Two slots dump every millisecond and latch for a periodic TIC while edges on both event pins
  // every second cycle keep the timebase offering and the error latch pending on missed events,
  // at a rate that keeps the missed-event counters clear of saturation. A third
  // slot is disabled during the storm for a status record. A second part after a reset adds the
  // symbol and search sources (see all_sources_symbols).
  static task sys_rec_all_sources(lmk_env env);
    lmk_track_bench bench = new(env, "sys_rec_all_sources");
    lmk_strobe_log log = new();
    lmk_record recs[$];
    longint start_block;
    longint unsigned start;
    longint unsigned n;
    longint unsigned tic_first;
    longint unsigned drain_sample;
    longint unsigned event_time;
    bit [31:0] created;
    bit [31:0] storm_seq[2];
    bit [31:0] drops_before[REC_TYPES];
    bit [31:0] drops_after[REC_TYPES];
    bit [31:0] missed;
    bit [31:0] data;
    bit [1:0] resp;
    int unsigned edges;
    int unsigned total_drops;
    int unsigned read_type[REC_TYPES];
    int unsigned storm_type[REC_TYPES];
    int unsigned slot_dumps[int];
    int unsigned slots[3] = '{3, 30, 17};
    bit seen[bit [31:0]];
    bit stop;

    env.max_cycles = 900_000;
    void'(bench.add_gps(4, 0.0, 0.0));
    void'(bench.add_gps(9, 100.0, 0.0));
    void'(bench.add_gps(12, 300.0, 0.0));
    bench.setup(1'b0);
    env.fe.add_listener(log);
    start = env.cycle();
    env.host.write(R_EVENT_CTRL, 32'hF3);
    start_block = bench.block_ahead(BAND_GPS, 8);
    bench.arm_slot(slots[0], bench.from_truth(0, 0, start_block, 1));
    bench.arm_slot(slots[1], bench.from_truth(1, 1, start_block, 1));
    bench.arm_slot(slots[2], bench.from_truth(2, 2, start_block, 1));

    // Every slot dumps before the storm begins, so each dumps again during it
    while (slot_dumps.size() < 3 && env.cycle() < start + 400_000) begin
      env.wait_cycles(2000);
      env.host.drain(recs);
      foreach (recs[k]) if (recs[k].type_ == REC_DUMP) slot_dumps[recs[k].slot]++;
    end
    lmk_check(slot_dumps.size() == 3, $sformatf("%0d slots dumped before the storm", slot_dumps.size()));

    // Periodic TICs every millisecond, the first one early in the storm
    n = log.sample_count(env.cycle());
    tic_first = 4 * ((n + 8000 + 3) / 4);
    env.host.write(R_TIC_PERIOD, 40_000);
    env.host.write(R_TIC_FIRST_LO, tic_first[31:0]);
    env.host.write(R_TIC_FIRST_HI, tic_first[63:32]);
    env.host.write(R_TIC_CTRL, 32'h1);

    // Storm of 1.2 ms. Drop counters saturate at 65,535, so the storm is kept short enough for
    // exact counts
    env.axil.read(R_REC_NEXT_SEQ, storm_seq[0], resp);
    for (int t = 0; t < REC_TYPES; t++) env.axil.read(R_REC_DROPS + 16'(4 * t), drops_before[t], resp);
    event_time = log.sample_count(env.cycle());
    stop = 0;
    fork
      begin
        repeat (48_000) begin
          @(posedge env.tb.clk);
          env.tb.events <= ~env.tb.events;
          edges += 2;
          env.wait_cycles(1);
        end
        stop = 1;
      end
      begin
        env.wait_cycles(64_000);
        env.host.disable_slot(slots[2], resp);
        lmk_check(resp == RESP_OKAY, $sformatf("disable of slot %0d answered %0d", slots[2], resp));
      end
      while (!stop) begin
        env.wait_cycles(5000);
        env.host.drain(recs);
      end
    join
    env.axil.read(R_REC_NEXT_SEQ, storm_seq[1], resp);
    for (int t = 0; t < REC_TYPES; t++) env.axil.read(R_REC_DROPS + 16'(4 * t), drops_after[t], resp);
    env.host.write(R_TIC_CTRL, 32'h0);

    // Drain until every created record is read or counted as dropped
    repeat (100) begin
      env.wait_cycles(1000);
      env.host.drain(recs);
      env.axil.read(R_REC_NEXT_SEQ, created, resp);
      total_drops = 0;
      for (int t = 0; t < REC_TYPES; t++) begin
        env.axil.read(R_REC_DROPS + 16'(4 * t), data, resp);
        total_drops += data;
      end
      if (created == recs.size() + total_drops) break;
    end
    drain_sample = log.sample_count(env.cycle());
    env.axil.read(R_EVENT0_MISSED, missed, resp);
    env.axil.read(R_EVENT1_MISSED, data, resp);
    missed += data;

    // Sequence numbers and drops
    check_order(recs, "all sources");
    lmk_check(created == recs.size() + total_drops,
              $sformatf("%0d created, %0d read and %0d dropped", created, recs.size(), total_drops));
    foreach (recs[k]) seen[recs[k].seq] = 1;
    begin
      int unsigned gaps = 0;
      for (bit [31:0] q = 0; q < created; q++) if (!seen.exists(q)) gaps++;
      lmk_check(gaps == total_drops, $sformatf("%0d sequence gaps, %0d drops", gaps, total_drops));
    end
    foreach (recs[k]) begin
      lmk_check(recs[k].type_ < REC_TYPES, $sformatf("record %s of no known type", recs[k].sprint()));
      if (recs[k].type_ >= REC_TYPES) continue;
      read_type[recs[k].type_]++;
      if (recs[k].seq >= storm_seq[0] && recs[k].seq < storm_seq[1]) storm_type[recs[k].type_]++;
    end
    begin
      bit [31:0] dropped_events;
      env.axil.read(R_REC_DROPS + 16'(4 * REC_EVENT), dropped_events, resp);
      lmk_check(read_type[REC_EVENT] + dropped_events + missed == edges,
                $sformatf("EVENT: %0d read, %0d dropped and %0d missed of %0d edges",
                          read_type[REC_EVENT], dropped_events, missed, edges));
    end

    // Every source took part in the storm, read or dropped. No attitude pair is enabled, so
    // there must be no DIFF record at all.
    for (int t = 0; t < REC_TYPES; t++) begin
      if (t == int'(REC_SYMBOLS) || t == int'(REC_ACQ) || t == int'(REC_DIFF)) continue;
      lmk_check(storm_type[t] + drops_after[t] - drops_before[t] > 0,
                $sformatf("type %0d: no record created during the storm", t));
    end
    lmk_check(read_type[REC_DIFF] == 0 && drops_after[REC_DIFF] == 0,
              $sformatf("DIFF: %0d read and %0d dropped with no pair enabled", read_type[REC_DIFF],
                        drops_after[REC_DIFF]));

    // Dumps of a slot follow one another epoch by epoch, so a missing epoch is a dropped dump
    begin
      int unsigned epoch_gaps = 0;
      bit [15:0] last_epoch[int];
      foreach (recs[k]) begin
        if (recs[k].type_ != REC_DUMP) continue;
        if (last_epoch.exists(recs[k].slot)) epoch_gaps += 16'(recs[k].aux - last_epoch[recs[k].slot]) - 1;
        last_epoch[recs[k].slot] = recs[k].aux;
      end
      lmk_check(epoch_gaps <= drops_after[REC_DUMP],
                $sformatf("%0d dump epochs missing, %0d dumps dropped", epoch_gaps, drops_after[REC_DUMP]));
    end

    // Measurement records of a TIC are its latched slots, and error records carry the sample
    // counter of their intake, no earlier than the tags of the event records before them
    foreach (recs[k]) begin
      if (recs[k].type_ == REC_TIC) begin
        int unsigned meas = 0;
        foreach (recs[m])
          if (recs[m].type_ == REC_MEAS && recs[m].aux == recs[k].aux) begin
            meas++;
            lmk_check(recs[m].seq < recs[k].seq && recs[m].time_ == recs[k].time_,
                      $sformatf("MEAS %s of TIC %s", recs[m].sprint(), recs[k].sprint()));
          end
        lmk_check(meas <= $countones({recs[k].word[3][15:0], recs[k].word[2]}),
                  $sformatf("%0d MEAS records for TIC %s", meas, recs[k].sprint()));
      end
      if (recs[k].type_ == REC_EVENT && 64'(recs[k].time_) > event_time) event_time = 64'(recs[k].time_);
      if (recs[k].type_ == REC_ERROR) begin
        lmk_check(64'(recs[k].time_) >= event_time && 64'(recs[k].time_) <= drain_sample,
                  $sformatf("error record time %0d outside %0d to %0d", recs[k].time_, event_time,
                            drain_sample));
        event_time = 64'(recs[k].time_);
      end
    end

    $display("all sources: %0d records, %0d dropped, storm seq %0d to %0d", recs.size(), total_drops,
             storm_seq[0], storm_seq[1]);
    for (int t = 0; t < REC_TYPES; t++)
      $display("  type %0d: %0d read, %0d in the storm, %0d dropped", t, read_type[t], storm_type[t],
               drops_after[t]);
    all_sources_symbols(env);
    report(env, "sys_rec_all_sources", start);
  endtask

  // SYMBOL AND SEARCH RECORDS AMONG THE OTHERS
  // Forty GPS slots on one antenna find the bit edge at a data transition two milliseconds after
  // their start, with a threshold and margin of one, and cut one 20 ms bit, while a capture runs.
  // In an event storm a one-pass search is started, and the slots are disabled so that their
  // STATUS dumps, and the SYMBOLS records that those dumps send, come around the end of the
  // search. The records of the storm are checked here, and the coverage tells whether all five
  // sources met in one cycle.
  static task all_sources_symbols(lmk_env env);
    lmk_track_bench bench = new(env, "sys_rec_all_sources");
    lmk_acq_host acq = new(env.host);
    lmk_sat sat;
    lmk_record recs[$];
    lmk_ctx_pkg::ctx_param_t param;
    lmk_ctx_pkg::ctx_ctrl_t ctrl;
    lmk_ctx_pkg::ctx_rates_t rates;
    lmk_ctx_pkg::ctx_code_t code;
    lmk_track_arm_t arm;
    bit [31:0] newest;
    bit [31:0] created;
    bit [31:0] data;
    bit [31:0] drops[REC_TYPES];
    bit [31:0] seq_before;
    bit [1:0] resp;
    bit busy;
    bit done;
    bit rejected;
    longint start_block;
    longint unsigned b_cycle;
    longint unsigned search_start;
    longint unsigned bit_end;
    longint unsigned limit;
    int unsigned seed = 1;
    int unsigned slots = 40;
    int unsigned total_drops;
    int unsigned made[REC_TYPES];
    int unsigned read_type[REC_TYPES];
    bit stop;

    env.max_cycles = env.cycle() + 2_800_000;
    env.fe.listeners.delete();
    env.gen.sats.delete();
    sat = bench.add_gps(9, 1023.0 * 18 + 100.0, 0.0);
    while (lmk_sat::hash_bit(seed, 1) == lmk_sat::hash_bit(seed, 0)) seed++;
    sat.data_seed = seed;
    sat.azimuth = 0.0;
    sat.cn0 = 50.0;
    bench.setup();
    env.fe.listeners.delete();
    env.host.write(R_EVENT_CTRL, 32'h50);
    env.host.write_bsync(1'b0, 20, 16'd1, 16'd1, 16'd1, 16'd1, 5'd0);

    // Forty slots on one signal, armed for one block. The newest block reads 0xFFFF until the
    // first block of the band completes.
    env.host.read(R_GPS_BLOCK, newest);
    start_block = longint'($signed(newest[15:0])) + 64;
    arm = bench.from_truth(0, 0, start_block, 1);
    param = '0;
    param.start_block = 16'(arm.start_block);
    param.prn = 6'(arm.prn);
    param.band = arm.band;
    ctrl = '0;
    ctrl.chip = 10'(arm.chip);
    ctrl.ms_in_bit = 5'(arm.ms_in_bit);
    ctrl.int_len = 5'(arm.int_len);
    ctrl.spacing = 3'(arm.spacing);
    rates.code_rate = arm.code_rate;
    rates.carr_rate = arm.carr_rate;
    code.epoch = arm.epoch;
    code.frac = arm.frac;
    lmk_check(arm.epoch == 18, $sformatf("slots start in epoch %0d, expected 18", arm.epoch));
    for (int s = 0; s < slots; s++) begin
      bit [63:0] words[5] = '{param, arm.carr, rates, code, ctrl};
      foreach (words[w]) env.host.write_word(s, w, words[w]);
      env.host.arm(s, resp);
      lmk_check(resp == RESP_OKAY, $sformatf("arm of slot %0d for block %0d answered %0d", s, start_block, resp));
    end

    // A capture for the search, then the end of the first bit at epoch 40
    acq.snap_setup(0, BAND_GPS, 0, 2 * 2046, 1'b0);
    acq.snap_start(resp, b_cycle);
    limit = env.cycle() + 400_000;
    do begin
      env.wait_cycles(2000);
      acq.snap_status(busy, done, rejected);
    end while (!done && env.cycle() < limit);
    lmk_check(done && !rejected, "capture for the search not done");
    bit_end = longint'($ceil((40.0 * 1023.0 - sat.code_chips) / 1.023e6 * 40.0e6));
    while (env.fe.strobes < bit_end + 8000) env.wait_cycles(2000);
    for (int s = 0; s < slots; s += 13) begin
      env.host.read_bsync_word(s, 0, data, resp);
      lmk_check(data[1:0] == 2'd3 && data[20:16] == 5'd0,
                $sformatf("slot %0d bit-sync word 0 %h, expected synchronized at ms-in-bit 0", s, data));
    end

    // Storm, search and stops
    env.host.write(R_EVENT_CTRL, 32'hF3);
    acq.acq_setup(9, BAND_GPS, 0, 1, 0, 1, 0, 1, 1);
    env.axil.read(R_REC_NEXT_SEQ, seq_before, resp);
    for (int t = 0; t < REC_TYPES; t++) env.axil.read(R_REC_DROPS + 16'(4 * t), drops[t], resp);
    stop = 0;
    fork
      begin
        while (!stop) begin
          @(posedge env.tb.clk);
          env.tb.events <= ~env.tb.events;
          env.wait_cycles(1);
        end
      end
      begin
        env.wait_cycles(200);
        acq.acq_start(resp, b_cycle);
        search_start = b_cycle;
        env.wait_cycles(1600);
        for (int s = 0; s < slots; s++) env.host.disable_slot(s, resp);
        $display("all sources: search started in cycle %0d, last disable answered in cycle %0d", search_start,
                 env.axil.last_b_cycle);
        env.wait_cycles(2500);
        stop = 1;
      end
    join

    // Every record created since the storm began is read or counted as dropped
    env.host.write(R_EVENT_CTRL, 32'h50);
    repeat (100) begin
      env.wait_cycles(1000);
      env.host.drain(recs);
      env.axil.read(R_REC_NEXT_SEQ, created, resp);
      total_drops = 0;
      for (int t = 0; t < REC_TYPES; t++) begin
        env.axil.read(R_REC_DROPS + 16'(4 * t), data, resp);
        total_drops += data;
      end
      if (created == recs.size() + total_drops) break;
    end
    lmk_check(created == recs.size() + total_drops,
              $sformatf("%0d created, %0d read and %0d dropped", created, recs.size(), total_drops));
    check_order(recs, "symbols and search");
    foreach (recs[k]) begin
      lmk_check(recs[k].type_ < REC_TYPES, $sformatf("record %s of no known type", recs[k].sprint()));
      if (recs[k].type_ < REC_TYPES) read_type[recs[k].type_]++;
      if (recs[k].type_ == 8'(REC_SYMBOLS))
        lmk_check(recs[k].slot < slots && recs[k].aux == 1 && recs[k].word[1][7:0] == 8'd20 && recs[k].word[0] == 20,
                  $sformatf("SYMBOLS record %s, expected one symbol of 20 ms from epoch 20 of slots 0 to %0d",
                            recs[k].sprint(), slots - 1));
    end
    for (int t = 0; t < REC_TYPES; t++) begin
      env.axil.read(R_REC_DROPS + 16'(4 * t), data, resp);
      made[t] = read_type[t] + data - drops[t];
    end
    lmk_check(made[REC_SYMBOLS] == slots, $sformatf("%0d SYMBOLS records created, one per slot expected",
                                                   made[REC_SYMBOLS]));
    lmk_check(made[REC_ACQ] == 1, $sformatf("%0d ACQ records created, one search", made[REC_ACQ]));
    lmk_check(made[REC_STATUS] == slots, $sformatf("%0d STATUS records created for %0d disabled slots",
                                                  made[REC_STATUS], slots));
    lmk_check(made[REC_DIFF] == 0, $sformatf("%0d DIFF records created with no pair enabled", made[REC_DIFF]));
    $display("all sources with symbols and search: %0d records created from sequence %0d, %0d dropped",
             created - seq_before, seq_before, total_drops);
    for (int t = 0; t < REC_TYPES; t++) $display("  type %0d: %0d created after the reset", t, made[t]);
  endtask


  // RESETS DURING A CAPTURE, A SEARCH, LOOP WORK AND A CLONE
  // Each test resets the block while the operation runs and register traffic is in flight, checks
  // the ports through the reset and the held first access after it, reads every register and slot
  // word at its reset value, and checks that the unit starts afresh.

  // A capture of 16 ms is cut by the reset. No capture is complete afterwards, so a search start
  // is refused.
  static task sys_reset_snap(lmk_env env);
    string name = "sys_reset_snap";
    lmk_acq_bench bench = new(env, name);
    lmk_acq_result_t result;
    longint unsigned start = env.cycle();
    longint unsigned b_cycle;
    bit [1:0] resp;
    bit busy;
    bit done;
    bit rejected;

    env.max_cycles = 600_000;
    void'(bench.add_gps(5, 300.0, 500.0));
    bench.setup();
    bench.capture(0, BAND_GPS, 0, 16 * 2046, 1'b0, resp);
    lmk_check(resp == RESP_OKAY, $sformatf("%s: SNAP_CTRL start answered %0d", name, resp));
    env.wait_cycles(2000 + $urandom_range(0, 4000));
    bench.acq.snap_status(busy, done, rejected);
    lmk_check(busy && !done && !rejected, $sformatf("%s: capture not running before the reset", name));
    env.fe.listeners.delete();
    reset_during(env, name, 3 + $urandom_range(0, 6), 1'b0);
    check_reset_state(env, name);

    bench.acq.acq_setup(5, BAND_GPS, 0, 1, 0, 1, 0, 1, 1);
    bench.acq.acq_start(resp, b_cycle);
    env.wait_cycles(10);
    bench.acq.acq_result(result);
    lmk_check(resp == RESP_OKAY && result.rejected && !result.busy && !result.done,
              $sformatf("%s: search start with no capture since the reset: busy %0d done %0d rejected %0d", name,
                        result.busy, result.done, result.rejected));
    first_record_after_reset(env, name, 32'h0030_0000);
    report(env, name, start);
  endtask

  // A search of six passes is cut by the reset. Its record never comes, and with the capture
  // gone a new search start is refused.
  static task sys_reset_search(lmk_env env);
    string name = "sys_reset_search";
    lmk_acq_bench bench = new(env, name);
    lmk_acq_result_t result;
    lmk_record recs[$];
    longint unsigned start = env.cycle();
    longint unsigned b_cycle;
    longint unsigned search_start;
    bit [1:0] resp;
    bit ok;
    bit [31:0] spacing = 32'(longint'(500.0 / 2.046e6 * 4294967296.0));

    env.max_cycles = 800_000;
    void'(bench.add_gps(5, 300.0, 500.0));
    env.gen.sats[0].azimuth = 0.0;
    bench.setup();
    bench.capture(0, BAND_GPS, 0, 2 * 2046, 1'b0, resp);
    bench.finish_capture(ok);
    lmk_check(ok, $sformatf("%s: capture before the search failed", name));
    bench.acq.acq_setup(5, BAND_GPS, 0, 2, -1, 3, spacing, 1, 2);
    bench.acq.acq_start(resp, b_cycle);
    search_start = env.cycle();
    env.wait_cycles(3000 + $urandom_range(0, 12000));
    bench.acq.acq_result(result);
    lmk_check(resp == RESP_OKAY && result.busy && !result.done && !result.rejected,
              $sformatf("%s: search not running before the reset (busy %0d done %0d rejected %0d)", name,
                        result.busy, result.done, result.rejected));
    env.fe.listeners.delete();
    reset_during(env, name, 3 + $urandom_range(0, 6), 1'b0);
    check_reset_state(env, name);

    bench.acq.acq_setup(5, BAND_GPS, 0, 1, 0, 1, spacing, 1, 1);
    bench.acq.acq_start(resp, b_cycle);
    env.wait_cycles(10);
    bench.acq.acq_result(result);
    lmk_check(resp == RESP_OKAY && result.rejected && !result.busy && !result.done,
              $sformatf("%s: search start after the reset: busy %0d done %0d rejected %0d", name, result.busy,
                        result.done, result.rejected));
    first_record_after_reset(env, name, 32'h0040_0000);

    // Past the end the cut search would have had, no search record
    if (env.cycle() < search_start + 6 * 4092 + 2000)
      env.wait_cycles(int'(search_start + 6 * 4092 + 2000 - env.cycle()));
    env.host.drain(recs);
    lmk_check(recs.size() == 0, $sformatf("%s: %0d records after the event record, the first %s", name,
                                          recs.size(), recs.size() > 0 ? recs[0].sprint() : ""));
    bench.acq.acq_result(result);
    lmk_check(!result.done && result.peak[0].power == 0 && result.noise_count == 0,
              $sformatf("%s: search results after the reset: done %0d power %0d noise cells %0d", name,
                        result.done, result.peak[0].power, result.noise_count));
    report(env, name, start);
  endtask

  // Twelve slots on the hardware loops dump in one round, and the reset comes while the loops'
  // queue still holds most of those dumps. After the reset the same slots run again with a fresh
  // model, so a dump or commit left over from before the reset shows as a mismatch.
  static task sys_reset_loop(lmk_env env);
    string name = "sys_reset_loop";
    lmk_loop_bench bench = new(env, name);
    lmk_loop_bench again;
    lmk_model_rec observed[$];
    longint unsigned start = env.cycle();
    longint unsigned limit;
    longint gps_start;
    int unsigned queued;

    env.max_cycles = 1_500_000;
    void'(bench.add_gps(9, 400.0, -800.0));
    bench.setup();
    bench.standard_profiles();
    gps_start = bench.block_ahead(BAND_GPS, 16);
    for (int s = 0; s < 12; s++)
      bench.arm_owned(2 * s, bench.offset_truth(0, s % 4, gps_start, 1, 5.0, 0.02), 1'b1, 1'b0);

    // Second burst of dumps, so the loops have state and the queue fills again
    limit = env.cycle() + 400_000;
    while (env.fe.strobes < gps_start * 256 + 40_000) env.wait_cycles(1000);
    do begin
      env.wait_cycles(16);
      bench.model.advance(env.cycle());
    end while (bench.model.loop_free < env.cycle() + 600 && env.cycle() < limit);
    env.wait_cycles(120);
    queued = (bench.model.loop_free > env.cycle()) ? int'((bench.model.loop_free - env.cycle()) / 73) : 0;
    $display("%s: reset with about %0d dumps in the loops' queue", name, queued);
    lmk_check(queued >= 4, $sformatf("%s: only %0d dumps queued at the reset", name, queued));
    env.fe.listeners.delete();
    reset_during(env, name, 3 + $urandom_range(0, 6), 1'b1);
    check_reset_state(env, name);

    // The same slots again, against a new model from input sample 0
    env.gen.sats.delete();
    again = new(env, name);
    void'(again.add_gps(9, 400.0, -800.0));
    again.setup(1'b1, 1'b0);
    again.standard_profiles();
    gps_start = again.block_ahead(BAND_GPS, 16);
    for (int s = 0; s < 12; s++)
      again.arm_owned(2 * s, again.offset_truth(0, s % 4, gps_start, 1, 5.0, 0.02), 1'b1, 1'b0);
    while (env.fe.strobes < gps_start * 256 + 3 * 40_000 + 2000) env.wait_cycles(1000);
    again.check_loop_words(0, "after the reset");
    again.finish(observed);
    report(env, name, start);
  endtask

  // A clone waiting for its capture is cut by the reset. Afterwards both slots are idle, and a
  // clone of the idle source is aborted.
  static task sys_reset_clone(lmk_env env);
    string name = "sys_reset_clone";
    lmk_acq_bench bench = new(env, name);
    lmk_model_clone_e predicted;
    longint unsigned start = env.cycle();
    longint unsigned b_cycle;
    longint unsigned limit;
    longint glo_start;
    bit [1:0] resp;
    bit [3:0] status;
    int code_offset;
    int carr_offset;
    int freq_offset;

    env.max_cycles = 800_000;
    void'(bench.add_glo(2, 210.5, 1700.0));
    bench.setup();
    glo_start = bench.block_ahead(BAND_GLO, 12);
    bench.arm_slot(3, bench.truth(0, 0, glo_start, 1));
    while (env.fe.strobes < glo_start * 128 + 2000) env.wait_cycles(500);
    bench.geometry_offsets(0, 0, 1, env.fe.strobes, code_offset, carr_offset, freq_offset);
    bench.wait_round_offset(100);
    bench.clone(bench.clone_request(3, 29, 1, code_offset, carr_offset, freq_offset, 1, 0), predicted, resp);
    bench.acq.clone_status(status);
    lmk_check(predicted == CLONE_WAITING && status[0],
              $sformatf("%s: clone not in progress before the reset (model %s, CLONE_STATUS %b)", name,
                        predicted.name(), status));
    env.fe.listeners.delete();
    reset_during(env, name, 3 + $urandom_range(0, 6), 1'b0);
    check_reset_state(env, name);

    bench.acq.clone_setup(3, 29, 1, 0, 0, 0, 1, 0);
    bench.acq.clone_start(resp, b_cycle);
    limit = env.cycle() + 4000;
    do begin
      env.wait_cycles(16);
      bench.acq.clone_status(status);
    end while (status[0] && env.cycle() < limit);
    lmk_check(resp == RESP_OKAY && status == 4'b0100,
              $sformatf("%s: clone of an idle source after the reset gives CLONE_STATUS %b, expected aborted",
                        name, status));
    expect_read(env, env.host.slot_addr(29, 32'(R_SLOT_STATUS)), 0, $sformatf("%s: target STATUS", name));
    first_record_after_reset(env, name, 32'h0050_0000);
    report(env, name, start);
  endtask

  // LATE LATCHES
  // Eight GPS slots, two in each phase, run with a strobe every sixth cycle, so the block that
  // holds T ends up to 1,530 cycles after the due strobe instead of 510. Sixteen requested TICs
  // step T over the first sixteen band samples of a block, which moves the end of the block of T
  // from 1,530 to 1,170 cycles after the due strobe in steps of 24, and with it the processing of
  // that block across the end of the 1,536-cycle window. An engine latches only while the TIC is active, and
  // a latch taken after the close is late. Every measurement record must belong to a latched slot
  // of its TIC, and the late latches that a TIC record adds to the count of the record before it
  // can only be slots of that earlier TIC that were expected and not latched. A last TIC at the
  // nominal rate carries the total.
  static task sys_tic_late_latch(lmk_env env);
    string name = "sys_tic_late_latch";
    lmk_track_bench bench = new(env, name);
    lmk_record recs[$];
    lmk_record tic_recs[$];
    longint start_block;
    longint unsigned start = env.cycle();
    int unsigned slots[8] = '{3, 8, 15, 20, 27, 32, 39, 44};
    bit [47:0] all_slots = '0;
    int unsigned meas[int];
    int unsigned missing = 0;

    env.max_cycles = 500_000;
    void'(bench.add_gps(4, 0.0, 0.0));
    bench.setup();
    start_block = bench.block_ahead(BAND_GPS, 24);
    foreach (slots[k]) begin
      bench.arm_slot(slots[k], bench.from_truth(0, 0, start_block, 1));
      all_slots[slots[k]] = 1'b1;
    end
    while (env.fe.strobes < 64'(start_block) * BLOCK_LEN * 4 + 2000) env.wait_cycles(200);

    env.fe.period = 6;
    env.wait_cycles(400);
    for (int k = 0; k < 17; k++) begin
      if (k == 16) begin
        env.fe.period = 2;
        env.wait_cycles(400);
      end
      while ((env.fe.strobes + 10) % 256 != 64'((4 * k) % 256)) @(posedge env.tb.clk);
      env.host.write(R_TIC_CTRL, 32'h2);
      env.wait_cycles(1536 + 6 * 20 + 1200);
    end
    env.wait_cycles(1000);
    env.host.drain(recs);

    foreach (recs[k]) if (recs[k].type_ == REC_TIC) tic_recs.push_back(recs[k]);
    lmk_check(tic_recs.size() == 17, $sformatf("%s: %0d TIC records, expected 17", name, tic_recs.size()));
    foreach (recs[k]) begin
      if (recs[k].type_ != REC_MEAS) continue;
      meas[recs[k].aux]++;
      if (recs[k].aux == 0 || recs[k].aux > tic_recs.size()) begin
        lmk_fail($sformatf("%s: measurement record of no TIC record: %s", name, recs[k].sprint()));
        continue;
      end
      lmk_check(tic_recs[recs[k].aux - 1].word[32'(recs[k].slot) / 32 + 2][recs[k].slot % 32] &&
                recs[k].time_ == tic_recs[recs[k].aux - 1].time_,
                $sformatf("%s: measurement record %s of a slot that TIC %0d does not mark latched", name,
                          recs[k].sprint(), recs[k].aux));
    end
    foreach (tic_recs[k]) begin
      bit [47:0] latched = {tic_recs[k].word[3][15:0], tic_recs[k].word[2]};
      bit [47:0] expected = {tic_recs[k].word[5][15:0], tic_recs[k].word[4]};
      int unsigned late = (k + 1 < tic_recs.size()) ? tic_recs[k + 1].word[6][31:16] - tic_recs[k].word[6][31:16] : 0;
      lmk_check(tic_recs[k].aux == k + 1 && tic_recs[k].flags[1] && tic_recs[k].word[6][15:0] == 0,
                $sformatf("%s: TIC record %0d: %s", name, k, tic_recs[k].sprint()));
      lmk_check(expected == all_slots, $sformatf("%s: TIC %0d expects slots %h, running %h", name, k + 1, expected,
                                                 all_slots));
      lmk_check(meas.exists(k + 1) ? meas[k + 1] == $countones(latched) : latched == 0,
                $sformatf("%s: TIC %0d marks %0d slots latched, %0d measurement records", name, k + 1,
                          $countones(latched), meas.exists(k + 1) ? meas[k + 1] : 0));
      lmk_check(late <= $countones(expected & ~latched),
                $sformatf("%s: %0d late latches after TIC %0d, which missed %0d slots", name, late, k + 1,
                          $countones(expected & ~latched)));
      missing += $countones(expected & ~latched);
      $display("%s: TIC %0d at T %0d (band sample %0d of its block): %0d latched, %0d late", name, k + 1,
               tic_recs[k].time_, (tic_recs[k].time_ / 4) % 64, $countones(latched), late);
    end
    if (tic_recs.size() > 0)
      $display("%s: %0d slots missed their TIC in the window, %0d of them latched late", name, missing,
               tic_recs[$].word[6][31:16]);
    report(env, name, start);
  endtask

  // TIC WHILE BEHIND
  // Four slots take a rate update whose backward code step of 0.75 chip borrows from the epoch
  // count on the epoch sample of their third epoch, so behind is set from that sample until the
  // code phase reaches the epoch again. One TIC falls on the epoch sample of one slot of each band
  // and a few band samples after it for the other, inside the behind interval. The measurement
  // records are compared bit-exact with the model by the scoreboard.
  static task sys_tic_behind(lmk_env env);
    string name = "sys_tic_behind";
    lmk_track_bench bench = new(env, name);
    lmk_model_rec observed[$];
    int unsigned slots[4] = '{13, 27, 26, 40};
    int sats[4] = '{1, 1, 0, 0};
    int unsigned after[4] = '{4, 0, 3, 0};  // band samples from the epoch sample to T
    bit signed [15:0] code_step = -16'sd24576;
    bit [31:0] targets[4];
    longint glo_start;
    longint unsigned tic;
    longint unsigned start = env.cycle();

    env.max_cycles = 800_000;
    void'(bench.add_gps(4, 0.0, 0.0));
    void'(bench.add_glo(0, 0.0, 0.0));
    bench.setup();
    glo_start = bench.block_ahead(BAND_GLO, 16);
    tic = 4 * ((2 * (glo_start * BLOCK_LEN + 400 + 2 * 20_000) + 3) / 4);

    // Slots placed so that the target epoch falls on the chosen band sample
    foreach (slots[k]) begin
      bit glonass = sats[k] == 1;
      int unsigned d = glonass ? 2 : 4;
      int unsigned length = glonass ? GLO_CODE_LEN : GPS_CODE_LEN;
      longint start_block = glonass ? glo_start : glo_start / 2;
      longint epoch_len = glonass ? 20_000 : 10_000;
      longint epoch_sample = longint'(tic / d) - longint'(after[k]);
      longint first = epoch_sample - start_block * BLOCK_LEN - 2 * epoch_len;
      lmk_track_arm_t arm = bench.from_truth(sats[k], k, start_block, 1);
      longint pos0;
      longint goal;
      longint steps;
      lmk_track_bench::place_epoch(arm, first);
      targets[k] = arm.epoch + 3;
      pos0 = lmk_track_bench::position(length, arm.epoch, arm.chip, arm.frac);
      goal = (longint'(targets[k]) * length) <<< 32;
      steps = (goal - pos0 + longint'(arm.code_rate) - 1) / longint'(arm.code_rate);
      if (first < 0 || start_block * BLOCK_LEN + steps != epoch_sample)
        bench.fail($sformatf("set-up: slot %0d epoch %0d on band sample %0d, wanted %0d", slots[k], targets[k],
                             start_block * BLOCK_LEN + steps, epoch_sample));
      bench.arm_slot(slots[k], arm);
    end
    foreach (slots[k]) begin
      lmk_model_slot slot = bench.model.slots[slots[k]];
      bit accepted;
      bench.commit_rate(slots[k], slot.carr_rate, slot.code_rate, 16'sd0, code_step, targets[k], accepted);
      if (!accepted) bench.fail($sformatf("slot %0d rate commit refused", slots[k]));
    end
    bench.periodic_tic(tic, 40_000, 1);
    while (env.fe.strobes < tic + 1_000) env.wait_cycles(500);
    env.host.write(R_TIC_CTRL, 32'h0);
    while (env.fe.strobes < tic + 30_000) env.wait_cycles(2000);
    bench.finish(observed);

    // The model latched every slot once, with the epoch count borrowed back below the epoch raised
    foreach (slots[k]) begin
      int seen = 0;
      foreach (observed[o]) if (observed[o].kind == REC_MEAS && observed[o].slot == slots[k]) seen++;
      if (bench.model.expect_meas[slots[k]].size() != 1 || seen != 1)
        bench.fail($sformatf("slot %0d: %0d measurements in the model, %0d in the ring, expected 1", slots[k],
                             bench.model.expect_meas[slots[k]].size(), seen));
      else if (bench.model.expect_meas[slots[k]][0].word[0] != targets[k] - 1)
        bench.fail($sformatf("slot %0d: the model latched epoch %0d, so behind was not set at T (epoch %0d raised)",
                             slots[k], bench.model.expect_meas[slots[k]][0].word[0], targets[k]));
    end
    if (bench.model.borrows[BAND_GPS] != 2 || bench.model.borrows[BAND_GLO] != 2)
      bench.fail($sformatf("code steps borrowed %0d times (GPS) and %0d (GLONASS), expected 2 each",
                           bench.model.borrows[BAND_GPS], bench.model.borrows[BAND_GLO]));
    report(env, name, start);
  endtask

  // STICKY BITS AND COUNTERS OF THE SLOTS
  // Each sticky slot flag and loop word that normal operation can set is provoked, read set,
  // cleared as the register section gives it and read clear, with the expected values from the
  // register and loop sections and from the model. Every record is then compared with the model.
  // FAULT and RESYNC_LOST are not provoked. FAULT needs a double-bit error in the context memory,
  // and RESYNC_LOST a running slot that falls more than 64 blocks behind, which the round rules
  // never allow from the pins.
  static task slot_flags(lmk_env env, lmk_track_bench bench, int unsigned slot, bit [31:0] expected, string what);
    bit [31:0] value;
    bit [1:0] resp;
    env.axil.read(env.host.slot_addr(slot, 32'(R_SLOT_FLAGS)), value, resp);
    if (resp != RESP_OKAY || value != expected)
      bench.fail($sformatf("%s: slot %0d FLAGS %h resp %0d, expected %h", what, slot, value, resp, expected));
  endtask

  static task clear_flags(lmk_env env, lmk_track_bench bench, int unsigned slot, bit [31:0] bits);
    bit [1:0] resp;
    env.axil.write(env.host.slot_addr(slot, 32'(R_SLOT_FLAGS)), bits, resp);
    if (resp != RESP_OKAY) bench.fail($sformatf("slot %0d FLAGS write %h answered %0d", slot, bits, resp));
  endtask

  static task loop_word(lmk_env env, lmk_track_bench bench, int unsigned slot, int unsigned word,
                        output bit [31:0] value);
    bit [1:0] resp;
    env.host.read_loop_word(slot, word, value, resp);
    if (resp != RESP_OKAY) bench.fail($sformatf("slot %0d loop word %0d answered %0d", slot, word, resp));
  endtask

  static task write_loop_word(lmk_env env, lmk_track_bench bench, int unsigned slot, int unsigned word,
                              bit [31:0] value);
    bit [1:0] resp;
    env.axil.write(env.host.slot_addr(slot, 32'(R_SLOT_LOOP) + 4 * word), value, resp);
    if (resp != RESP_OKAY) bench.fail($sformatf("slot %0d loop word %0d write answered %0d", slot, word, resp));
  endtask

  static task sys_reg_sticky(lmk_env env);
    string name = "sys_reg_sticky";
    lmk_loop_bench bench = new(env, name);
    lmk_model_rec observed[$];
    lmk_loop_coeffs coeffs = new(15.0, 2, 10.0, 4.0, 1);
    longint unsigned start = env.cycle();
    localparam int unsigned LATE_SLOT = 7;
    localparam int unsigned PENDING_SLOT = 9;
    localparam int unsigned LOST_SLOT = 13;
    localparam int unsigned REFUSED_SLOT = 46;
    int unsigned missed_slots[3] = '{1, 3, 5};
    longint gps_start;
    longint glo_start;
    bit [31:0] value;
    bit [1:0] resp;
    bit accepted;

    env.max_cycles = 1_500_000;
    void'(bench.add_gps(2, 100.0, -1000.0));
    void'(bench.add_glo(1, 50.0, 700.0));
    bench.setup();
    bench.counted_errors[int'(ERR_RING_OVERRUN)] = 0;
    bench.standard_profiles();
    bench.profile(2, 32'h2, coeffs, 16'd10240, 16'd3);
    env.host.write(R_IRQ_STATUS, '1);

    // Hardware-owned slots on every even slot, all dumping on the same epoch, so the commit of a
    // phase 3 slot waits behind about twenty others in the loops
    gps_start = bench.block_ahead(BAND_GPS, 16);
    for (int s = 0; s < 24; s++)
      bench.arm_owned(2 * s, bench.offset_truth(0, s % 4, gps_start, 1, 5.0, 0.02), 1'b1, 1'b0);

    // A software slot on a PRN with no signal, in a profile that declares loss after 3 ms, and two
    // software slots on the GPS signal for the host's commits. The lock threshold of 40 dB-Hz lies
    // well above the cross-correlation of the 48 dB-Hz satellite on the other PRN, which read up to
    // 27 dB-Hz at 1 ms in one run.
    begin
      lmk_track_arm_t arm = bench.from_truth(0, 1, bench.block_ahead(BAND_GPS, 6), 1);
      arm.prn = 30;
      arm.profile = 2;
      bench.arm_slot(LOST_SLOT, arm);
      bench.arm_slot(LATE_SLOT, bench.from_truth(0, 2, bench.block_ahead(BAND_GPS, 6), 1));
      bench.arm_slot(PENDING_SLOT, bench.from_truth(0, 3, bench.block_ahead(BAND_GPS, 6), 1));
    end
    while (env.fe.strobes < gps_start * 256 + 2 * 40_000) env.wait_cycles(1000);
    bench.model.advance(env.cycle());

    // RATE_LATE and MODE_LATE: host commits for the epoch already raised
    begin
      lmk_model_slot slot = bench.model.slots[LATE_SLOT];
      lmk_ctx_pkg::ctx_mode_t mode = '0;
      mode.int_len = 5'd1;
      mode.spacing = 3'd4;
      mode.target = slot.last_raised;
      bench.commit_rate(LATE_SLOT, slot.carr_rate, slot.code_rate, 16'sd0, 16'sd0, slot.last_raised, accepted);
      if (!accepted) bench.fail("late rate commit refused");
      bench.commit_mode(LATE_SLOT, mode, accepted);
      if (!accepted) bench.fail("late mode commit refused");
      env.wait_cycles(3 * ROUND_CYCLES);
      bench.model.advance(env.cycle());
      if (!slot.rate_late || !slot.mode_late)
        bench.fail($sformatf("the model has rate late %0d and mode late %0d", slot.rate_late, slot.mode_late));
      slot_flags(env, bench, LATE_SLOT, 32'h6, "late updates");
      clear_flags(env, bench, LATE_SLOT, 32'h0);
      slot_flags(env, bench, LATE_SLOT, 32'h6, "after a write of zeros");
      clear_flags(env, bench, LATE_SLOT, 32'h2);
      slot_flags(env, bench, LATE_SLOT, 32'h4, "after RATE_LATE was cleared");
      clear_flags(env, bench, LATE_SLOT, 32'h4);
      slot_flags(env, bench, LATE_SLOT, 32'h0, "after MODE_LATE was cleared");
      slot.rate_late = 0;
      slot.mode_late = 0;
      env.host.read(R_LATE_UPDATES, value);
      if (value != 32'(bench.model.late_total))
        bench.fail($sformatf("LATE_UPDATES %0d, model %0d", value, bench.model.late_total));
    end

    // REFUSED: a host commit into a pending channel
    begin
      lmk_model_slot slot = bench.model.slots[PENDING_SLOT];
      bench.commit_rate(PENDING_SLOT, slot.carr_rate, slot.code_rate, 16'sd0, 16'sd0, slot.last_raised + 200, accepted);
      if (!accepted) bench.fail("rate commit far ahead refused");
      bench.commit_rate(PENDING_SLOT, slot.carr_rate, slot.code_rate, 16'sd0, 16'sd0, slot.last_raised + 201, accepted);
      if (accepted) bench.fail("rate commit into a pending channel accepted");
      slot_flags(env, bench, PENDING_SLOT, 32'h8, "refused host commit");
      clear_flags(env, bench, PENDING_SLOT, 32'h8);
      slot_flags(env, bench, PENDING_SLOT, 32'h0, "after REFUSED was cleared");
    end

    // LOOP_REFUSED: a hardware-owned slot disabled right after its dump, so that it is idle when
    // its commit leaves the loops' queue
    bench.model.advance(env.cycle());
    begin
      int known = bench.model.expect_slot[REFUSED_SLOT].size();
      longint unsigned next_dump;
      int unsigned refused_before = bench.model.hw_refused;
      while (bench.model.expect_slot[REFUSED_SLOT].size() == known) begin
        env.wait_cycles(32);
        bench.model.advance(env.cycle());
      end
      next_dump = bench.model.expect_slot[REFUSED_SLOT][$].cycle;
      if (next_dump > env.cycle()) env.wait_cycles(int'(next_dump - env.cycle()) + 4);
      env.host.disable_slot(REFUSED_SLOT, resp);
      bench.model.disable_slot(REFUSED_SLOT, env.axil.last_b_cycle);
      if (resp != RESP_OKAY) bench.fail($sformatf("disable of slot %0d answered %0d", REFUSED_SLOT, resp));
      env.wait_cycles(4_000);
      bench.model.advance(env.cycle());
      if (bench.model.slots[REFUSED_SLOT].state != SLOT_IDLE || bench.model.hw_refused == refused_before ||
          bench.model.loop.state[REFUSED_SLOT].refused == 0)
        bench.fail($sformatf("the model refuses no commit of slot %0d (state %0d, count %0d), so the case was not reached",
                             REFUSED_SLOT, bench.model.slots[REFUSED_SLOT].state,
                             bench.model.loop.state[REFUSED_SLOT].refused));
      loop_word(env, bench, REFUSED_SLOT, 7, value);
      if (value != 32'(bench.model.loop.state[REFUSED_SLOT].refused))
        bench.fail($sformatf("slot %0d LOOP_REFUSED %0d, model %0d", REFUSED_SLOT, value,
                             bench.model.loop.state[REFUSED_SLOT].refused));
      slot_flags(env, bench, REFUSED_SLOT, 32'h8, "refused hardware commit");
      write_loop_word(env, bench, REFUSED_SLOT, 7, 32'h0);
      bench.model.loop.state[REFUSED_SLOT].refused = 0;
      loop_word(env, bench, REFUSED_SLOT, 7, value);
      if (value != 0) bench.fail($sformatf("slot %0d LOOP_REFUSED %0d after a write", REFUSED_SLOT, value));
      clear_flags(env, bench, REFUSED_SLOT, 32'h8);
      slot_flags(env, bench, REFUSED_SLOT, 32'h0, "after REFUSED was cleared");
    end

    // LOST: the loss timer of the slot without a signal reaches LOSS_TIME
    begin
      longint unsigned limit = env.cycle() + 8 * 80_000;
      while (!bench.model.loop.state[LOST_SLOT].lost_sticky && env.cycle() < limit) begin
        env.wait_cycles(500);
        bench.model.advance(env.cycle());
      end
      if (!bench.model.loop.state[LOST_SLOT].lost_sticky) bench.fail("the model never declares the loss of lock");

      // The dump of the loss shares its round with the two dozen dumps of the owned slots, whose
      // commits hold the queue, so the words are read well after the model's estimate of the write
      env.wait_cycles(4_000);
      bench.model.advance(env.cycle());
      bench.check_loop_words(LOST_SLOT, "loss declared");
      loop_word(env, bench, LOST_SLOT, 0, value);
      if (!value[3] || !value[2] || value[1] || value[31:16] < 3)
        bench.fail($sformatf("slot %0d LOOP_LOCK %h after the loss, expected LOST and lost set, no power lock, timer at least 3",
                             LOST_SLOT, value));
      env.host.read(R_IRQ_STATUS, value);
      if (!value[lmk_reg_pkg::IRQ_LOCK_LSB]) bench.fail($sformatf("IRQ_STATUS %h without LOCK after the loss", value));
      write_loop_word(env, bench, LOST_SLOT, 0, 32'hFFFF_FFF7);
      loop_word(env, bench, LOST_SLOT, 0, value);
      if (!value[3]) bench.fail($sformatf("slot %0d LOOP_LOCK %h: a write with bit 3 clear cleared LOST", LOST_SLOT, value));
      write_loop_word(env, bench, LOST_SLOT, 0, 32'h8);
      bench.model.loop.state[LOST_SLOT].lost_sticky = 0;
      loop_word(env, bench, LOST_SLOT, 0, value);
      if (value[3] || !value[2])
        bench.fail($sformatf("slot %0d LOOP_LOCK %h after LOST was cleared, expected LOST clear and lost set", LOST_SLOT,
                             value));
      env.host.write(R_IRQ_STATUS, 32'(1) << lmk_reg_pkg::IRQ_LOCK_LSB);
      env.host.read(R_IRQ_STATUS, value);
      if (value[lmk_reg_pkg::IRQ_LOCK_LSB]) bench.fail($sformatf("IRQ_STATUS %h: LOCK not cleared", value));

      // Power lock cannot come at this threshold, so the lost flag stays set and the next dumps
      // set LOST no more
      env.wait_cycles(2 * 80_000);
      bench.check_loop_words(LOST_SLOT, "two dumps after the clear");
      loop_word(env, bench, LOST_SLOT, 0, value);
      if (value[3] || bench.model.loop.state[LOST_SLOT].lost_sticky || value[1])
        bench.fail($sformatf("slot %0d LOOP_LOCK %h, model LOST %0d, two dumps after the clear", LOST_SLOT, value,
                             bench.model.loop.state[LOST_SLOT].lost_sticky));
    end

    // START_MISSED: the strobe held high over three start blocks, so that the rounds pass over
    // every second block and at least one slot finds its start block gone
    glo_start = bench.block_ahead(BAND_GLO, 32);
    foreach (missed_slots[k])
      bench.arm_slot(missed_slots[k], bench.from_truth(1, k, glo_start + k, 1));
    while (bench.model.newest(BAND_GLO, env.cycle()) < glo_start - 4) env.wait_cycles(16);
    env.fe.stick(3_000);
    env.wait_cycles(6_000);
    bench.model.advance(env.cycle());
    begin
      int unsigned missed = 0;
      foreach (missed_slots[k]) begin
        lmk_model_slot slot = bench.model.slots[missed_slots[k]];
        missed += slot.start_missed;
        slot_flags(env, bench, missed_slots[k], {31'h0, slot.start_missed}, "start blocks passed over");
        if (slot.start_missed) begin
          clear_flags(env, bench, missed_slots[k], 32'h1);
          slot_flags(env, bench, missed_slots[k], 32'h0, "after START_MISSED was cleared");
          slot.start_missed = 0;
        end
      end
      if (missed == 0 || missed == 3)
        bench.fail($sformatf("the model has %0d of 3 slots missing their start", missed));
    end

    env.wait_cycles(20_000);
    bench.finish(observed);
    report(env, name, start);
  endtask

`endif

endclass
