class lmk_model_rec;

  rec_type_e       kind;
  bit [7:0]        slot;
  bit [15:0]       flags;
  bit [31:0]       seq;
  bit [47:0]       sample_time;
  bit [15:0]       aux;
  bit [31:0]       word[12];
  longint unsigned cycle;          // when the prediction was formed
  bit [63:0]       rates;          // {code, carrier} in effect, dumps only
  bit [31:0]       epoch;          // full epoch count, dumps only

  function new(rec_type_e kind = REC_DUMP, bit [7:0] slot = 0);
    this.kind = kind;
    this.slot = slot;
    foreach (word[w]) word[w] = 0;
  endfunction

  function string describe();
    string text;
    text = $sformatf("%s slot %0d flags %04h time %0d aux %04h", kind.name(), slot, flags,
                     sample_time, aux);
    foreach (word[w]) text = {text, $sformatf(" %08h", word[w])};
    return text;
  endfunction

  // Field of the first difference, or an empty string
  function string differ(lmk_model_rec other, output string expected, output string observed);
    expected = "";
    observed = "";
    if (kind != other.kind) begin
      expected = kind.name();
      observed = other.kind.name();
      return "type";
    end
    if (slot != other.slot) begin
      expected = $sformatf("%0d", slot);
      observed = $sformatf("%0d", other.slot);
      return "slot";
    end
    if (flags != other.flags) begin
      expected = $sformatf("%04h", flags);
      observed = $sformatf("%04h", other.flags);
      return "flags";
    end
    if (sample_time != other.sample_time) begin
      expected = $sformatf("%0d", sample_time);
      observed = $sformatf("%0d", other.sample_time);
      return "sample_time";
    end
    if (aux != other.aux) begin
      expected = $sformatf("%04h", aux);
      observed = $sformatf("%04h", other.aux);
      return "aux";
    end
    foreach (word[w]) begin
      if (word[w] != other.word[w]) begin
        expected = $sformatf("%08h (%0d)", word[w], $signed(word[w]));
        observed = $sformatf("%08h (%0d)", other.word[w], $signed(other.word[w]));
        return $sformatf("word[%0d]", w);
      end
    end
    return "";
  endfunction

endclass
