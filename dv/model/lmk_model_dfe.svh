class lmk_model_dfe;

  // CONFIGURATION
  int unsigned dc_shift;
  bit [31:0]   gps_fcw;
  bit [31:0]   glo_fcw;
  int unsigned gps_shift;
  int unsigned glo_shift;

  // STATE
  longint      acc[2];
  bit [31:0]   ph_gps;
  bit [31:0]   ph_glo;
  longint unsigned index;
  int          v_gps[2][16];           // mixer outputs by input sample mod 16
  int          v_glo[2][16];

  iq_t         gps_samples[$];         // band sample n at position n
  iq_t         glo_samples[$];

  static const int cos_head[17] = '{127, 126, 125, 122, 117, 112, 106, 98, 90, 81, 71, 60, 49, 37,
                                    25, 12, 0};
  static const int h_glo[11] = '{3, 0, -16, 0, 77, 128, 77, 0, -16, 0, 3};
  static const int h_gps[15] = '{-1, -2, 0, 7, 19, 34, 46, 51, 46, 34, 19, 7, 0, -2, -1};
  localparam int H_GLO = 5;
  localparam int H_GPS = 7;

  function new();
    reset();
  endfunction

  function void reset();
    acc = '{0, 0};
    ph_gps = 0;
    ph_glo = 0;
    index = 0;
    foreach (v_gps[r, k]) begin
      v_gps[r][k] = 0;
      v_glo[r][k] = 0;
    end
    gps_samples.delete();
    glo_samples.delete();
  endfunction

  static function int cos_t(int unsigned k);
    k = k % 64;
    if (k <= 16) return cos_head[k];
    if (k <= 32) return -cos_head[32 - k];
    if (k <= 48) return -cos_head[k - 32];
    return cos_head[64 - k];
  endfunction

  static function int sin_t(int unsigned k);
    return cos_t((k + 48) % 64);
  endfunction

  static function int requantize(longint w, int unsigned r);
    longint z;
    if (r == 0) z = w;
    else z = (w + (longint'(1) << (r - 1))) >>> r;
    if (z > 7) z = 7;
    if (z < -8) z = -8;
    return int'(z);
  endfunction

  function int dc_remove(int rail, int x);
    longint e;
    longint y;
    if (dc_shift == 0) begin
      acc[rail] = 0;
      return x;
    end
    e = acc[rail] >>> dc_shift;
    y = x - e;
    acc[rail] += y;
    return int'(y);
  endfunction

  // One input sample. Band samples are formed as soon as the last tap of their filter has arrived.
  function void push(bit [3:0] raw_i, bit [3:0] raw_q);
    int y[2];
    int k;
    int slot;
    longint w[2];
    iq_t s;

    y[0] = dc_remove(0, int'($signed(raw_i)));
    y[1] = dc_remove(1, int'($signed(raw_q)));
    slot = int'(index % 16);

    // MIXERS
    k = int'(ph_gps[31:26]);
    v_gps[0][slot] = y[0] * cos_t(k) + y[1] * sin_t(k);
    v_gps[1][slot] = y[1] * cos_t(k) - y[0] * sin_t(k);
    k = int'(ph_glo[31:26]);
    v_glo[0][slot] = y[0] * cos_t(k) + y[1] * sin_t(k);
    v_glo[1][slot] = y[1] * cos_t(k) - y[0] * sin_t(k);
    ph_gps += gps_fcw;
    ph_glo += glo_fcw;

    // GLONASS FILTER
    if (index >= H_GLO && ((index - H_GLO) % 2) == 0) begin
      longint unsigned center = index - H_GLO;
      for (int rail = 0; rail < 2; rail++) begin
        w[rail] = 0;
        for (int j = -H_GLO; j <= H_GLO; j++) begin
          longint m = longint'(center) - j;
          if (m >= 0) w[rail] += h_glo[j + H_GLO] * v_glo[rail][m % 16];
        end
      end
      s.i = requantize(w[0], glo_shift);
      s.q = requantize(w[1], glo_shift);
      glo_samples.push_back(s);
    end

    // GPS FILTER
    if (index >= H_GPS && ((index - H_GPS) % 4) == 0) begin
      longint unsigned center = index - H_GPS;
      for (int rail = 0; rail < 2; rail++) begin
        w[rail] = 0;
        for (int j = -H_GPS; j <= H_GPS; j++) begin
          longint m = longint'(center) - j;
          if (m >= 0) w[rail] += h_gps[j + H_GPS] * v_gps[rail][m % 16];
        end
      end
      s.i = requantize(w[0], gps_shift);
      s.q = requantize(w[1], gps_shift);
      gps_samples.push_back(s);
    end
    index++;
  endfunction

  function iq_t sample(band_e band, longint unsigned n);
    if (band == BAND_GPS) return gps_samples[n];
    return glo_samples[n];
  endfunction

  function longint unsigned count(band_e band);
    return (band == BAND_GPS) ? gps_samples.size() : glo_samples.size();
  endfunction

endclass
