// Directed cases, applied at the end of the given round.

bit gap_small_done;
bit dump_tic_done;
bit [1:0] dump_tic_seen;
longint unsigned dump_tic_time = '1;
int dump_tic_slot = -1;
int dump_tic_number = -1;
int tic_number;

task automatic set_tic(longint unsigned t, string what);
  tic.active = 1'b1;
  tic.sample = t;
  tic_number++;
  tic.number = 16'(tic_number);
  $display("[%0t] TIC %0d at input sample %0d (%s)", $time, tic_number, t, what);
endtask

task automatic scenario(longint r);
  case (r)
    1: begin
      // GPS, epoch on sample 0 of the second block, code step of -0.01 chip at 0.004 chip on the epoch sample
      arm(0, BAND_GPS, 5, 1, 0.155, 0.05, 64, 0.004, 1, 0, 4, 0, 0, 2);
      commit_rate(0, 1001, 0.1552, 0.0501, -328, 1000);
      // GLONASS channel -7, epoch on sample 63, meander wipe, one-chip spacing
      arm(1, BAND_GLO, 0, 2, 0.153, -0.197, 63, 0.02, 2, 1, 0, 1, 7, 2);
      commit_mode(1, 1004, 1, 0, 5, 1, 0, 0);
      commit_rate(1, 1004, 0.1531, -0.1969, -32768, -7000);
      // GPS, epoch on sample 1, step of almost one chip forward
      arm(2, BAND_GPS, 31, 3, 0.157, -0.01, 1, 0.001, 3, 2, 1, 0, 3, 2);
      commit_rate(2, 1003, 0.1569, -0.0102, 32767, -32768);
      // GLONASS, epoch on sample 62, mode update off a dump epoch
      arm(3, BAND_GLO, 0, 0, 0.151, 0.13, 62, 0.05, 4, 3, 7, 0, 11, 2);
      commit_mode(3, 1005, 2, 1, 2, 1, 1, 0);
      // Latch on the epoch sample of slot 0 while the step leaves it behind
      set_tic(epoch_time(0, 64, 0.004, 1), "GPS epoch sample with a backward step");
    end
    300: set_tic(4 * 64 * (round_full[BAND_GPS] + 3), "first sample of a GPS block");
    330: set_tic(4 * (64 * (round_full[BAND_GPS] + 3) + 63), "last sample of a GPS block");
    360: set_tic(2 * 64 * (round_full[BAND_GLO] + 3), "first sample of a GLONASS block");
    390: set_tic(2 * (64 * (round_full[BAND_GLO] + 3) + 62), "last even sample of a GLONASS block");
    420: tic.active = 1'b0;
    450: begin
      // Forward half-chip step two epochs ahead
      commit_rate(1, last_raised(1) + 2, 0.1530, -0.1971, 16384, 12345);
    end
    700: begin
      // Target already raised: late
      commit_rate(0, last_raised(0), 0.1551, 0.0502, 100, 100);
    end
    900: begin
      commit_mode(2, last_raised(2) - 1, 2, 1, 1, 0, 0, 0);
    end
    1000: disable_req[3] = 1;
    1010: arm(3, BAND_GLO, 0, 1, 0.152, 0.11, 10, 0.01, 1, 0, 3, 0, 0, -1);
    1020: begin
      state[2] = SLOT_FAULTED;
      fault_report[2] = 1;
    end
    1100: begin
      arm(2, BAND_GPS, 12, 0, 0.154, 0.021, 40, 0.03, 2, 1, 6, 0, 5, 2);
      // Mode update on the epoch that starts the first integration
      commit_mode(2, 1003, 3, 1, 6, 0, 1, 9);
    end
    1200: begin
      longint unsigned t;
      int m = 20;
      arm(3, BAND_GLO, 0, 3, 0.152, -0.09, m, 0.01, 1, 0, 3, 0, 0, 2);
      t = epoch_time(3, m, 0.01, 2);
      if (t % 4 != 0) begin
        m++;
        arm(3, BAND_GLO, 0, 3, 0.152, -0.09, m, 0.01, 1, 0, 3, 0, 0, 2);
        t = epoch_time(3, m, 0.01, 2);
      end
      set_tic(t, "dump sample of a GLONASS slot");
      dump_tic_done = 1;
      dump_tic_time = t;
      dump_tic_slot = NUM_ENGINE * 3 + ENGINE;
      dump_tic_number = tic_number;
    end
    1450: tic.active = 1'b0;
    1560: disable_req[3] = 1;
    1580: arm(3, BAND_GLO, 0, 2, 0.153, 0.03, 64, 0.02, 2, 1, 4, 0, 3, 2);
    // Overrun right after the start block, with the next epoch on the first sample of the next block
    1582: gap_rounds = 2;
    1800: gap_rounds = 70;
    1850: begin
      arm(1, BAND_GLO, 0, 2, 0.150, -0.197, 33, 0.0, 3, 2, 0, 1, 19, 2);
      arm(3, BAND_GLO, 0, 1, 0.149, 0.17, 32, 0.001, 1, 0, 5, 0, 0, 2);
    end
    default: ;
  endcase
  // Overrun of three blocks timed so that the advance crosses a GLONASS epoch
  if (r >= 1620 && r < 1790 && !gap_small_done && state[1] == SLOT_RUNNING
      && ctx[1].ctrl.chip >= 465 && ctx[1].ctrl.chip <= 495) begin
    gap_rounds = 3;
    gap_small_done = 1;
  end
endtask

task automatic scenario_final_checks();
  if (n_short == 0 || n_partial == 0 || n_status < 5 || n_latch < 8 || n_skip < 3 || n_late < 2
      || n_applied < 6 || n_pending == 0 || !gap_small_done || dump_tic_seen != 2'b11 || n_dump < 20) begin
    $error("scenario did not reach every case");
    errors++;
  end
endtask
