// Beats taken on the aiding port, for the model
virtual class lmk_aid_listener;
  pure virtual function void taken(bit [63:0] data, bit last, longint unsigned cycle);
endclass

// One message on the port, as beats with their TLAST
class lmk_aid_beats;
  bit [63:0] data[$];
  bit        last[$];
  string     kind = "aid";
endclass

// Aiding of one slot from the generator's truth
class lmk_aid_stream;
  int unsigned     slot;
  int              sat;                // index into the generator's satellites
  int unsigned     antenna;
  real             period_ms = 1.0;
  real             latency_ms = 0.0;   // tag older than the send time
  real             jitter_ms = 0.0;    // uniform extra latency, 0 to this
  real             error_hz = 0.0;     // rms of the frequency error
  real             offset_hz = 0.0;    // fixed frequency error
  bit              on = 1'b1;
  bit              wrong_gen;          // send GEN + 1 instead of the slot's generation
  longint unsigned next_sample = '1;  // input sample of the next send, none until set
  int unsigned     sent;

  function new(int unsigned slot, int sat, int unsigned antenna);
    this.slot = slot;
    this.sat = sat;
    this.antenna = antenna;
  endfunction
endclass

class lmk_aid_src;

  virtual lmk_tb_if tb;
  lmk_host          host;
  lmk_sig_gen       gen;
  lmk_fe_driver     fe;
  lmk_aid_listener  listeners[$];

  // PORT KNOBS
  int unsigned      gap_percent = 30;  // chance of idle cycles before a beat
  int unsigned      gap_max = 3;
  int unsigned      seed = 1;

  // STREAMS
  lmk_aid_stream    streams[$];
  bit [7:0]         slot_gen[64];      // aiding generation as last read in LOOP_AID
  bit               streaming;
  bit               read_each_round = 1'b1;  // read the generations before every round of sends
  longint unsigned  max_lag;           // input samples from a send's due sample to its send, at most

  // ACCOUNTING
  lmk_aid_beats     queue[$];
  longint unsigned  beats_taken;
  longint unsigned  messages_sent;     // messages whose last beat was taken
  longint unsigned  stall_cycles[$];   // every cycle with TVALID high and TREADY low
  longint unsigned  last_taken_cycle;
  bit [63:0]        sent_beat[$];      // every beat taken, in order
  bit               sent_last[$];

  local lmk_aid_beats current;
  local int unsigned  beat_index;
  local int unsigned  idle_left;

  function new(virtual lmk_tb_if tb, lmk_host host, lmk_sig_gen gen, lmk_fe_driver fe);
    this.tb = tb;
    this.host = host;
    this.gen = gen;
    this.fe = fe;
    foreach (slot_gen[s]) slot_gen[s] = 0;
  endfunction

  function void add_listener(lmk_aid_listener listener);
    listeners.push_back(listener);
  endfunction

  function lmk_aid_stream add_stream(int unsigned slot, int sat, int unsigned antenna);
    lmk_aid_stream stream = new(slot, sat, antenna);
    streams.push_back(stream);
    return stream;
  endfunction

  // MESSAGES
  static function bit [63:0] head_beat(bit [7:0] slot, bit [7:0] generation, bit [47:0] tag);
    return {tag, generation, 2'b00, slot[5:0]};
  endfunction

  function void send(bit [7:0] slot, bit [7:0] generation, bit [47:0] tag, bit [31:0] freq, bit [31:0] rate);
    lmk_aid_beats m = new();
    m.data = '{head_beat(slot, generation, tag), {rate, freq}};
    m.last = '{1'b0, 1'b1};
    queue.push_back(m);
  endfunction

  // Framing errors: TLAST on the first beat, or on the third
  function void send_one_beat(bit [7:0] slot, bit [7:0] generation, bit [47:0] tag);
    lmk_aid_beats m = new();
    m.kind = "one beat";
    m.data = '{head_beat(slot, generation, tag)};
    m.last = '{1'b1};
    queue.push_back(m);
  endfunction

  function void send_three_beats(bit [7:0] slot, bit [7:0] generation, bit [47:0] tag, bit [31:0] freq,
                                 bit [31:0] rate);
    lmk_aid_beats m = new();
    m.kind = "three beats";
    m.data = '{head_beat(slot, generation, tag), {rate, freq}, {rate, freq}};
    m.last = '{1'b0, 1'b0, 1'b1};
    queue.push_back(m);
  endfunction

  // Drops the message in progress and every queued one, for a reset of the block
  function void abort();
    queue.delete();
    current = null;
    idle_left = 0;
    tb.aid_tvalid <= 1'b0;
    tb.aid_tlast <= 1'b0;
  endfunction

  function bit idle();
    return queue.size() == 0 && current == null;
  endfunction

  task wait_idle(longint unsigned limit = 2_000_000);
    longint unsigned start = tb.cycle;
    while (!idle() && tb.cycle - start < limit) @(posedge tb.clk);
    @(posedge tb.clk);
  endtask

  // TRUTH
  // Carrier frequency and its rate at the antenna, Doppler only, from central differences of the
  // generator's phase
  function real cycles_at(int s, int unsigned a, longint n);
    lmk_roll_gen roll;
    if ($cast(roll, gen)) return roll.roll_carrier_cycles(s, a, longint'(n));
    return gen.carrier_cycles(s, a, longint'(n));
  endfunction

  // The differences never reach before input sample 0, so the first samples take the slope a
  // little later
  function real doppler_hz(int s, int unsigned a, longint n);
    longint half = 2_000;
    longint centre = (n < half) ? half : n;
    real hz = (cycles_at(s, a, centre + half) - cycles_at(s, a, centre - half)) / (2.0 * half / gen.sample_rate);
    return hz - (gen.sats[s].carrier_hz() - 1590.0e6);
  endfunction

  function real doppler_rate(int s, int unsigned a, longint n);
    longint half = 40_000;
    longint centre = (n < half + 2_000) ? half + 2_000 : n;
    return (doppler_hz(s, a, centre + half) - doppler_hz(s, a, centre - half)) / (2.0 * half / gen.sample_rate);
  endfunction

  static function real band_rate(bit glonass);
    return glonass ? 20.0e6 : 10.0e6;
  endfunction

  // FREQ and RATE for a frequency in Hz and a rate in Hz/s
  static function bit [31:0] freq_word(real hz, bit glonass);
    return 32'(longint'($floor(hz / band_rate(glonass) * 4294967296.0 + 0.5)));
  endfunction

  static function bit [31:0] rate_word(real hz_per_s, bit glonass);
    return 32'(longint'($floor(hz_per_s * 1.0e-3 / band_rate(glonass) * 1099511627776.0 + 0.5)));
  endfunction

  function real gaussian();
    real u1 = (real'($urandom) + 1.0) / 4294967296.0;
    real u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // Message of a stream for the current input sample
  function void truth_message(lmk_aid_stream stream, longint unsigned now);
    bit glonass = gen.sats[stream.sat].glonass;
    real latency = stream.latency_ms + stream.jitter_ms * real'($urandom_range(1000)) / 1000.0;
    longint tag = longint'(now) - longint'($floor(latency * 40_000.0 + 0.5));
    real hz;
    bit [7:0] g = slot_gen[stream.slot] + (stream.wrong_gen ? 8'd1 : 8'd0);
    if (tag < 0) tag = 0;
    hz = doppler_hz(stream.sat, stream.antenna, tag);

    // Without roll the phase difference must give the satellite's own Doppler
    if (gen.roll_rate == 0.0) begin
      real direct = gen.sats[stream.sat].doppler_at(real'(tag) / gen.sample_rate);
      if (hz - direct > 0.01 || direct - hz > 0.01)
        lmk_fail($sformatf("aiding source: Doppler %0.4f Hz from the phase, %0.4f Hz from the satellite", hz, direct));
    end
    hz += stream.offset_hz + stream.error_hz * gaussian();
    send(8'(stream.slot), g, 48'(tag), freq_word(hz, glonass),
         rate_word(doppler_rate(stream.sat, stream.antenna, tag), glonass));
    stream.sent++;
  endfunction

  // GENERATIONS AS SOFTWARE READS THEM
  task read_generation(int unsigned slot, output bit [31:0] word);
    bit [1:0] resp;
    host.read_loop_word(slot, 6, word, resp);
    if (resp == 2'b00) slot_gen[slot] = word[15:8];
  endtask

  task read_generations();
    bit [31:0] word;
    foreach (streams[k]) if (streams[k].on) read_generation(streams[k].slot, word);
  endtask

  // Sends every stream's message when its period comes round, reading the generations once per
  // round of sends
  task stream_loop();
    streaming = 1'b1;
    while (streaming) begin
      bit due = 1'b0;
      longint unsigned now = fe.strobes;
      foreach (streams[k]) if (streams[k].on && now >= streams[k].next_sample) due = 1'b1;
      if (due) begin
        if (read_each_round) read_generations();
        now = fe.strobes;
        foreach (streams[k]) begin
          if (!streams[k].on || now < streams[k].next_sample) continue;
          if (now - streams[k].next_sample > max_lag) max_lag = now - streams[k].next_sample;
          truth_message(streams[k], now);
          streams[k].next_sample += longint'($floor(streams[k].period_ms * 40_000.0 + 0.5));
          if (streams[k].next_sample <= now) streams[k].next_sample = now + 1;
        end
      end
      repeat (50) @(posedge tb.clk);
    end
  endtask

  function void start_streams();
    fork
      stream_loop();
    join_none
  endfunction

  // PORT DRIVER
  // The handshake of each edge is read just after it, then the beat for the next edge is driven
  task run();
    void'($urandom(seed));
    tb.aid_tvalid <= 1'b0;
    tb.aid_tlast <= 1'b0;
    tb.aid_tdata <= '0;
    forever begin
      @(posedge tb.clk);
      if (tb.aid_tvalid === 1'b1 && current != null) begin
        if (tb.aid_tready === 1'b1) begin
          bit last = current.last[beat_index];
          beats_taken++;
          last_taken_cycle = tb.cycle;
          sent_beat.push_back(current.data[beat_index]);
          sent_last.push_back(last);
          foreach (listeners[l]) listeners[l].taken(current.data[beat_index], last, tb.cycle);
          beat_index++;
          if (beat_index >= current.data.size()) begin
            messages_sent++;
            current = null;
          end
          if ($urandom_range(99) < gap_percent) idle_left = $urandom_range(gap_max, 1);
        end else stall_cycles.push_back(tb.cycle);
      end
      if (current == null && queue.size() > 0 && idle_left == 0) begin
        current = queue.pop_front();
        beat_index = 0;
      end
      if (idle_left > 0 || current == null) begin
        if (idle_left > 0) idle_left--;
        tb.aid_tvalid <= 1'b0;
        tb.aid_tlast <= 1'b0;
      end else begin
        tb.aid_tvalid <= 1'b1;
        tb.aid_tdata <= current.data[beat_index];
        tb.aid_tlast <= current.last[beat_index];
      end
    end
  endtask

  // Stall cycles from the given cycle on
  function int unsigned stalls_after(longint unsigned cycle);
    int unsigned count = 0;
    foreach (stall_cycles[c]) if (stall_cycles[c] >= cycle) count++;
    return count;
  endfunction

endclass
