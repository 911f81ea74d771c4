// Bit-edge histogram and the edge decisions of one dump.
module lmk_bsync_search
  import lmk_pkg::*;
  import lmk_cfg_pkg::*;
  import lmk_bsync_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    input  entry_t                       entry_i,
    // verilator lint_on UNUSEDSIGNAL
    input  state_t                       state_i,       // state before the dump
    input  logic                         use_i,         // the dump is used
    input  logic                         contiguous_i,
    input  logic       [HIST_WORD_W-1:0] hist_i,        // histogram word of the dump's position
    input  logic       [      BIN_W-1:0] count_i,       // the dump's bin after the increment
    input  logic       [      BIN_W-1:0] other_i,       // the bin 10 positions away
    input  logic       [      BIN_W-1:0] value_i,       // the rank value of the dump's position
    input  logic                         above_i,       // count_i > other_i
    // verilator lint_off UNUSEDSIGNAL
    input  bsync_cfg_t                   cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    output state_t                       state_o,
    output logic                         hist_we_o,
    output logic       [HIST_WORD_W-1:0] hist_o,
    output logic                         synced_o,      // bit edge declared on this dump
    output logic                         edge_here_o    // that edge lies at the dump's start
);

  logic                                piece;
  logic                                searching;
  logic                                piece_wipe;  // wipe of the piece's integration
  logic                                wiped;  // the engine negated the piece
  logic                                sign;  // sign of the piece as sent
  logic                                change;
  logic [         MS_W-1:0]            position;
  logic [         MS_W-1:0]            folded;
  logic [              2:0]            word_index;
  logic [              1:0]            lane;
  logic [BINS_PER_WORD-1:0][BIN_W-1:0] counts;
  logic [        BIN_W-1:0]            count_new;
  logic [        BIN_W-1:0]            count_other;
  logic [         MS_W-1:0]            rank_pos;
  logic [        BIN_W-1:0]            threshold;
  logic [        BIN_W-1:0]            margin;
  logic [         MS_W-1:0]            best_pos;
  logic [        BIN_W-1:0]            best;
  logic [        BIN_W-1:0]            second;
  logic                                declare;
  logic                                edge_check;
  logic [        BIN_W-1:0]            larger;
  logic [        BIN_W-1:0]            spread;
  logic                                edge_found;
  logic [         MS_W-1:0]            edge_pos;
  logic [        BIN_W-1:0]            value;
  logic                                same_pos;
  logic                                above_best;
  logic                                above_second;
  logic                                lead_same;
  logic                                lead_take;
  logic                                lead_raise;
  logic                                lead_keep;
  logic                                lead_met;
  logic                                ranking;
  logic [         MS_W-1:0]            residue_here;  // the epoch before the dump's
  logic [         MS_W-1:0]            residue_opposite;
  logic [         MS_W-1:0]            residue_best;
  logic [         MS_W-1:0]            edge_residue;
  logic                                glo;

  assign glo = state_i.band == BAND_GLO;
  assign threshold = glo ? cfg_i.glo_threshold : cfg_i.gps_threshold;
  assign margin = glo ? cfg_i.glo_margin : cfg_i.gps_margin;

  // SIGN CHANGE
  // A slot can start with the wipe already on (a clone of a synchronized slot), so the wipe is
  // undone first, or the meander edges would vanish from the histogram.
  assign piece = (entry_i.int_len == LEN_W'(1)) && !entry_i.invalid;
  assign searching = (state_i.stage == STAGE_SEARCH) || (state_i.stage == STAGE_MEANDER);
  assign piece_wipe = entry_i.first ? entry_i.wipe : state_i.last_wipe;
  assign wiped = glo && piece_wipe && (entry_i.position >= MS_W'(HALF_BIT));
  assign sign = entry_i.prompt[SUM_W-1] ^ wiped;
  assign change = use_i && searching && piece && state_i.last_piece && contiguous_i &&
                  (sign != state_i.last_sign);

  assign position = entry_i.position;
  assign lane = entry_i.lane;
  assign word_index = entry_i.hist_word;
  assign folded = (position >= MS_W'(HALF_BIT)) ? position - MS_W'(HALF_BIT) : position;

  // HISTOGRAM
  assign counts = hist_i;
  assign count_new = count_i;
  assign count_other = other_i;

  always_comb begin
    hist_o = counts;
    hist_o[BIN_W*lane+:BIN_W] = count_new;
  end
  assign hist_we_o = change;

  // BEST AND SECOND
  assign rank_pos = glo ? folded : position;

  // The four outcomes of the update are formed side by side and picked last, to keep the
  // decision off the end of the increment.
  assign value = value_i;
  assign same_pos = rank_pos == state_i.best_pos;
  assign above_best = value > state_i.best;
  assign above_second = value > state_i.second;
  assign lead_same = (value >= threshold) && (value - state_i.second >= margin);
  assign lead_take = (value >= threshold) && (value - state_i.best >= margin);
  assign lead_raise = (state_i.best >= threshold) && (state_i.best - value >= margin);
  assign lead_keep = (state_i.best >= threshold) && (state_i.best - state_i.second >= margin);
  assign ranking = change && (state_i.stage == STAGE_SEARCH);

  always_comb begin
    best_pos = state_i.best_pos;
    best = state_i.best;
    second = state_i.second;
    lead_met = lead_keep;
    if (ranking) begin
      if (same_pos) begin
        best = value;
        lead_met = lead_same;
      end else if (above_best) begin
        second = state_i.best;
        best_pos = rank_pos;
        best = value;
        lead_met = lead_take;
      end else if (above_second) begin
        second   = value;
        lead_met = lead_raise;
      end
    end
  end

  assign declare = ranking && lead_met;

  // GLONASS BIT EDGE
  assign edge_check = change && glo &&
                      ((state_i.stage == STAGE_MEANDER && folded == MS_W'(state_i.meander)) ||
                       (declare && folded == best_pos));
  assign larger = above_i ? count_new : count_other;
  assign spread = above_i ? count_new - count_other : count_other - count_new;
  assign edge_found = glo ? (edge_check && larger >= threshold && spread >= margin) : declare;
  assign edge_pos = glo ? (above_i ? add20(position, MS_W'(HALF_BIT)) : position) : best_pos;

  // Edge residue of each candidate position
  assign residue_here = sub20(entry_i.residue, MS_W'(1));
  assign residue_opposite = add20(residue_here, MS_W'(HALF_BIT));
  assign residue_best = add20(entry_i.residue, sub20(state_i.best_pos, entry_i.ms_in_bit));
  assign edge_residue = glo ? (above_i ? residue_opposite : residue_here) :
                        (ranking && (same_pos || above_best)) ? residue_here : residue_best;

  // NEXT STATE
  always_comb begin
    state_o = state_i;
    state_o.best_pos = best_pos;
    state_o.best = best;
    state_o.second = second;
    if (change) begin
      state_o.hist_mask[word_index] = 1'b1;
    end
    if (declare && glo) begin
      state_o.stage   = STAGE_MEANDER;
      state_o.meander = 4'(best_pos);
    end
    if (edge_found) begin
      state_o.stage = STAGE_SYNC;
      state_o.edge_pos = edge_pos;
      state_o.edge_residue = edge_residue;
    end
    if (use_i) begin
      state_o.last_piece = piece;
      state_o.last_sign  = sign;
    end
  end

  assign synced_o = edge_found;
  assign edge_here_o = edge_found && (glo ? !above_i : (same_pos || above_best));

endmodule
