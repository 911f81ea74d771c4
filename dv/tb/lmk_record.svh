class lmk_record;
  bit [7:0]        type_;
  bit [7:0]        slot;
  bit [15:0]       flags;
  bit [31:0]       seq;
  bit [47:0]       time_;
  bit [15:0]       aux;
  bit [31:0]       word[12];
  bit [31:0]       index;     // ring entry it was read from

  static function lmk_record from_beats(bit [63:0] beats[8]);
    lmk_record r = new();
    r.type_ = beats[0][7:0];
    r.slot = beats[0][15:8];
    r.flags = beats[0][31:16];
    r.seq = beats[0][63:32];
    r.time_ = beats[1][47:0];
    r.aux = beats[1][63:48];
    for (int w = 0; w < 12; w++) r.word[w] = beats[2 + w / 2][32 * (w % 2) +: 32];
    return r;
  endfunction

  function bit [63:0] word64(int w);
    return {word[w + 1], word[w]};
  endfunction

  function string sprint();
    return $sformatf("type %0d slot %0d flags %h seq %0d time %0d aux %0d w0 %h w1 %h w2 %h w3 %h",
                     type_, slot, flags, seq, time_, aux, word[0], word[1], word[2], word[3]);
  endfunction
endclass
