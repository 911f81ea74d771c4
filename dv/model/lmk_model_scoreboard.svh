class lmk_model_scoreboard;

  string           name;
  int unsigned     errors;
  int unsigned     compared;
  int unsigned     max_reports = 10;
  string           messages[$];
  int unsigned     allowed_errors[rec_type_e];
  bit              allow_late_errors;
  lmk_model_att    att;                // DIFF records are compared when set
  lmk_model_aid    aid;                // aiding drop records are counted when set

  function new(string name = "track");
    this.name = name;
  endfunction

  function void report(string text);
    errors++;
    if (errors <= max_reports) messages.push_back(text);
  endfunction

  // One stream in order. Predictions formed before the settle cycle must all have arrived.
  function void compare_stream(string label, lmk_model_rec expected[$], lmk_model_rec observed[$],
                               longint unsigned settle);
    string field;
    string want;
    string got;
    int unsigned required = 0;
    foreach (expected[e]) if (expected[e].cycle < settle) required = e + 1;

    foreach (observed[o]) begin
      if (o >= expected.size()) begin
        report($sformatf("%s record %0d (seq %0d) not predicted: %s", label, o, observed[o].seq,
                         observed[o].describe()));
        return;
      end
      field = expected[o].differ(observed[o], want, got);
      compared++;
      if (field != "") begin
        report($sformatf("%s record %0d (seq %0d) field %s expected %s observed %s\n  expected %s\n  observed %s",
                         label, o, observed[o].seq, field, want, got, expected[o].describe(),
                         observed[o].describe()));
      end
    end
    if (observed.size() < required)
      report($sformatf("%s: %0d records arrived, %0d predicted by cycle %0d; first missing: %s",
                       label, observed.size(), required, settle,
                       expected[observed.size()].describe()));
  endfunction

  function void check(lmk_model_track model, lmk_model_rec observed[$], longint unsigned settle,
                      bit gaps_allowed = 0);
    lmk_model_rec by_slot[NUM_SLOT][$];
    lmk_model_rec by_meas[NUM_SLOT][$];
    lmk_model_rec tic_records[$];
    lmk_model_rec by_symbols[NUM_SLOT][$];
    lmk_model_rec diff_records[$];
    int unsigned refused_pulses = 0;
    int unsigned aid_pulses = 0;

    // SEQUENCE
    foreach (observed[o]) begin
      if (o > 0 && !gaps_allowed && observed[o].seq != observed[o-1].seq + 1)
        report($sformatf("sequence gap at ring record %0d: %0d after %0d", o, observed[o].seq,
                         observed[o-1].seq));
      if (o > 0 && gaps_allowed && $signed(observed[o].seq - observed[o-1].seq) <= 0)
        report($sformatf("sequence not increasing at ring record %0d", o));
    end

    // STREAMS
    foreach (observed[o]) begin
      lmk_model_rec rec = observed[o];
      case (rec.kind)
        REC_DUMP, REC_STATUS: begin
          if (rec.slot < NUM_SLOT) by_slot[rec.slot].push_back(rec);
          else report($sformatf("%s record with slot %0d", rec.kind.name(), rec.slot));
        end
        REC_MEAS: begin
          if (rec.slot < NUM_SLOT) by_meas[rec.slot].push_back(rec);
          else report($sformatf("MEAS record with slot %0d", rec.slot));
        end
        REC_TIC: tic_records.push_back(rec);
        REC_DIFF: begin
          if (att != null) diff_records.push_back(rec);
          else report($sformatf("unexpected record: %s", rec.describe()));
        end
        REC_SYMBOLS: begin
          if (rec.slot < NUM_SLOT) by_symbols[rec.slot].push_back(rec);
          else report($sformatf("SYMBOLS record with slot %0d", rec.slot));
        end
        REC_ERROR: begin
          if (rec.aux == ERR_COMMIT_REFUSED) refused_pulses += rec.word[0];
          else if (aid != null && rec.aux == ERR_AID_DROP) aid_pulses += rec.word[0];
          else if (!(allow_late_errors && rec.aux == ERR_LATE_UPDATE))
            report($sformatf("unexpected error record: %s", rec.describe()));
        end
        default: report($sformatf("unexpected record: %s", rec.describe()));
      endcase
    end
    for (int s = 0; s < NUM_SLOT; s++) begin
      compare_stream($sformatf("slot %0d dumps", s), model.expect_slot[s], by_slot[s], settle);
      compare_stream($sformatf("slot %0d measurements", s), model.expect_meas[s], by_meas[s], settle);
    end
    compare_stream("TIC", model.expect_tic, tic_records, settle);
    if (att != null) compare_stream("DIFF", att.expect_diff, diff_records, settle);
    for (int s = 0; s < NUM_SLOT; s++)
      compare_stream($sformatf("slot %0d symbols", s), model.bsync.expect_sym[s], by_symbols[s], settle);
    if (aid != null && aid_pulses != aid.pulses)
      report($sformatf("error records report %0d dropped aiding messages, the model %0d", aid_pulses,
                       aid.pulses));
    if (refused_pulses != model.hw_refused)
      report($sformatf("error records report %0d refused hardware commits, the model %0d",
                       refused_pulses, model.hw_refused));
  endfunction

endclass
