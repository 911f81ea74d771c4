// All four antennas share the carrier windup of the roll, so it cancels in the clone offsets.
class lmk_roll_gen extends lmk_sig_gen;

  localparam real TWO_PI = 6.283185307179586;
  localparam real LIGHT = 299792458.0;

  // BODY AND PATTERN
  real             diameter = 3.0;       // m
  real             rpm = 4.0;
  real             pattern_power = 1.5;  // amplitude falls as ((1 + cos) / 2) ** power
  real             shadow = 0.05;        // amplitude behind the body
  real             phase_variation = 0.02;  // cycles of phase center variation at the horizon
  bit              windup_on = 1'b1;

  function new(virtual lmk_tb_if tb = null);
    super.new(tb);
    radius = diameter / 2.0;
    roll_rate = rpm * TWO_PI / 60.0;
  endfunction

  function void set_roll(real rpm_value, real angle);
    rpm = rpm_value;
    roll_rate = rpm * TWO_PI / 60.0;
    roll = angle;
  endfunction

  function real roll_angle(real t);
    return roll + roll_rate * t;
  endfunction

  // Cosine between the antenna's outward normal and the line of sight
  function real boresight(lmk_sat sat, int a, real t);
    return $sin(sat.off_axis) * $cos(antenna_angle(a, t) - sat.azimuth);
  endfunction

  function real roll_gain(lmk_sat sat, int a, real t);
    real c = boresight(sat, a, t);
    real g = ((1.0 + c) / 2.0) ** pattern_power;
    return g < shadow ? shadow : g;
  endfunction

  function real roll_delay(lmk_sat sat, int a, real t);
    return -radius * boresight(sat, a, t) / LIGHT;
  endfunction

  // Carrier cycles added by the antenna, from its phase pattern and the windup of a
  // right-hand polarized element turning with the body
  function real roll_phase(lmk_sat sat, int a, real t);
    real c = boresight(sat, a, t);
    real value = phase_variation * (1.0 - c);
    if (windup_on) value += roll_angle(t) / TWO_PI;
    return value;
  endfunction

  // TRUTH AT AN ANTENNA
  function real roll_code_chips(int s, int a, longint unsigned n);
    real t = real'(n) / sample_rate;
    return sats[s].code_at(t - roll_delay(sats[s], a, t));
  endfunction

  function real roll_carrier_cycles(int s, int a, longint unsigned n);
    real t = real'(n) / sample_rate;
    return sats[s].carrier_at(t) - sats[s].carrier_hz() * roll_delay(sats[s], a, t)
           + roll_phase(sats[s], a, t);
  endfunction

  // Carrier frequency at an antenna, from a central difference over one millisecond
  function real roll_carrier_hz(int s, int a, longint unsigned n);
    longint unsigned half = 20_000;
    longint unsigned low = n > half ? n - half : 0;
    return (roll_carrier_cycles(s, a, n + half) - roll_carrier_cycles(s, a, low)) /
           (real'(n + half - low) / sample_rate);
  endfunction

  virtual function void next(output bit [3:0] i[4], output bit [3:0] q[4]);
    real t = real'(index) / sample_rate;
    for (int a = 0; a < 4; a++) begin
      real si = 0.0;
      real sq = 0.0;
      real scale;
      int unsigned word = fixed_gain;
      if (follow_gain && tb != null) word = 32'(tb.fe_gain[a]);
      scale = lsb_at_zero * (10.0 ** (gain_step_db * word / 20.0));
      foreach (sats[s]) begin
        lmk_sat sat = sats[s];
        real delay = roll_delay(sat, a, t);
        real amp = $sqrt(2.0 * (10.0 ** (sat.cn0 / 10.0)) / sample_rate) * roll_gain(sat, a, t);
        real phase = sat.carrier_at(t) - sat.carrier_hz() * delay + roll_phase(sat, a, t);
        real angle = TWO_PI * (phase - $floor(phase));
        if (sat.chip_sign(sat.code_at(t - delay))) amp = -amp;
        si += amp * $cos(angle);
        sq += amp * $sin(angle);
      end
      if (noise_on) begin
        si += gaussian();
        sq += gaussian();
      end
      i[a] = quantize(si * scale);
      q[a] = quantize(sq * scale);
    end
    index++;
  endfunction

endclass
