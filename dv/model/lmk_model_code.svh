class lmk_model_code;

  static bit gps_table[GPS_PRN_MAX+1][GPS_CODE_LEN];
  static bit glo_table[GLO_CODE_LEN];
  static bit built;

  // G2 phase selector taps, indexed by PRN
  static const int unsigned tap_a[GPS_PRN_MAX+1] = '{0,
    2, 3, 4, 5, 1, 2, 1, 2, 3, 2, 3, 5, 6, 7, 8, 9, 1, 2, 3, 4,
    5, 6, 1, 4, 5, 6, 7, 8, 1, 2, 3, 4, 5, 4, 1, 2, 4};
  static const int unsigned tap_b[GPS_PRN_MAX+1] = '{0,
    6, 7, 8, 9, 9, 10, 8, 9, 10, 3, 4, 6, 7, 8, 9, 10, 4, 5, 6, 7,
    8, 9, 3, 6, 7, 8, 9, 10, 6, 7, 8, 9, 10, 10, 7, 8, 10};

  static function void build();
    bit [10:1] g1;
    bit [10:1] g2;
    bit [9:1]  glo;
    bit        feedback;
    if (built) return;

    // GPS C/A
    for (int prn = GPS_PRN_MIN; prn <= GPS_PRN_MAX; prn++) begin
      g1 = '1;
      g2 = '1;
      for (int n = 0; n < GPS_CODE_LEN; n++) begin
        gps_table[prn][n] = g1[10] ^ g2[tap_a[prn]] ^ g2[tap_b[prn]];
        feedback = g1[3] ^ g1[10];
        g1 = {g1[9:1], feedback};
        feedback = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
        g2 = {g2[9:1], feedback};
      end
    end

    // GLONASS, 1 + x^5 + x^9 from all ones, seventh stage out
    glo = '1;
    for (int n = 0; n < GLO_CODE_LEN; n++) begin
      glo_table[n] = glo[7];
      feedback = glo[5] ^ glo[9];
      glo = {glo[8:1], feedback};
    end
    built = 1;
  endfunction

  static function int unsigned length(band_e band);
    return (band == BAND_GPS) ? GPS_CODE_LEN : GLO_CODE_LEN;
  endfunction

  static function bit chip(band_e band, int unsigned prn, int unsigned index);
    build();
    if (band == BAND_GLO) return glo_table[index % GLO_CODE_LEN];
    return gps_table[prn][index % GPS_CODE_LEN];
  endfunction

  // First ten chips as an octal number, the form in which the interface documents list them
  static function int unsigned head(band_e band, int unsigned prn);
    int unsigned value = 0;
    for (int n = 0; n < 10; n++) value = (value << 1) | chip(band, prn, n);
    return value;
  endfunction

endclass
