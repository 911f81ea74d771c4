module lmk_model_check;

  import lmk_pkg::*;
  import lmk_ctx_pkg::*;
  import lmk_rec_pkg::*;
  import lmk_model_pkg::*;

  int unsigned failures;

  task automatic expect_equal(string what, longint unsigned got, longint unsigned want);
    if (got != want) begin
      failures++;
      $error("%s: got %0h, want %0h", what, got, want);
    end
  endtask

  // GPS and GLONASS code heads, from the interface control documents
  task automatic check_codes();
    int unsigned heads[11] = '{0, 'o1440, 'o1620, 'o1710, 'o1744, 'o1133, 'o1455, 'o1131, 'o1454,
                               'o1626, 'o1504};
    int ones;
    for (int prn = 1; prn <= 10; prn++)
      expect_equal($sformatf("PRN %0d head", prn), lmk_model_code::head(BAND_GPS, prn), heads[prn]);
    for (int prn = 1; prn <= 37; prn++) begin
      ones = 0;
      for (int n = 0; n < GPS_CODE_LEN; n++) ones += lmk_model_code::chip(BAND_GPS, prn, n);
      expect_equal($sformatf("PRN %0d balance", prn), ones, 512);
    end
    ones = 0;
    for (int n = 0; n < GLO_CODE_LEN; n++) ones += lmk_model_code::chip(BAND_GLO, 0, n);
    expect_equal("GLONASS balance", ones, 256);
    expect_equal("GLONASS head", lmk_model_code::head(BAND_GLO, 0), 10'b1111111000);
  endtask

  task automatic check_tables();
    int want_cos[17] = '{127, 126, 125, 122, 117, 112, 106, 98, 90, 81, 71, 60, 49, 37, 25, 12, 0};
    for (int k = 0; k < 64; k++) begin
      int c = lmk_model_track::round_away(127.0 * $cos(2.0 * 3.14159265358979 * k / 64.0));
      int s = lmk_model_track::round_away(127.0 * $sin(2.0 * 3.14159265358979 * k / 64.0));
      expect_equal($sformatf("DFE cos %0d", k), lmk_model_dfe::cos_t(k), c);
      expect_equal($sformatf("DFE sin %0d", k), lmk_model_dfe::sin_t(k), s);
    end
  endtask

  initial begin
    check_codes();
    check_tables();
    if (failures == 0) $display("TEST PASSED: model_check");
    else $error("model_check: %0d failures", failures);
    $finish;
  end

endmodule
