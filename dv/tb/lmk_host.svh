class lmk_host;

  lmk_axil_driver  axil;
  lmk_axi_mem      mem;

  bit [31:0]       ring_base;
  int unsigned     ring_size;
  int unsigned     rd_index;         // software copy of REC_RD_INDEX
  bit [1:0]        last_resp;        // response of the last write_word or read_word
  int unsigned     bad_responses;    // non-OKAY responses to helper accesses

  function new(lmk_axil_driver axil, lmk_axi_mem mem);
    this.axil = axil;
    this.mem = mem;
  endfunction

  // REGISTER ACCESS
  task write(bit [15:0] addr, bit [31:0] data);
    bit [1:0] resp;
    axil.write(addr, data, resp);
    if (resp != RESP_OKAY) begin
      bad_responses++;
      $error("host: write %h = %h answered %0d", addr, data, resp);
    end
  endtask

  task read(bit [15:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    axil.read(addr, data, resp);
    if (resp != RESP_OKAY) begin
      bad_responses++;
      $error("host: read %h answered %0d", addr, resp);
    end
  endtask

  // RECORD RING
  task setup_ring(bit [31:0] base, int unsigned size, int unsigned coal_count = 1,
                  int unsigned coal_timeout = 0, bit enable = 1'b1);
    ring_base = base;
    ring_size = size;
    rd_index = 0;
    write(R_REC_CTRL, 32'h0);
    write(R_REC_BASE, base);
    write(R_REC_SIZE, size);
    write(R_REC_RD_INDEX, 32'h0);
    write(R_REC_COAL_COUNT, coal_count);
    write(R_REC_COAL_TIMEOUT, coal_timeout);
    write(R_REC_CTRL, 32'h2);
    write(R_REC_CTRL, {31'h0, enable});
  endtask

  function lmk_record entry(int unsigned index);
    bit [63:0] beats[8];
    lmk_record r;
    for (int k = 0; k < 8; k++) beats[k] = mem.read64(ring_base + 64 * index + 8 * k);
    r = lmk_record::from_beats(beats);
    r.index = index;
    return r;
  endfunction

  task drain(ref lmk_record q[$]);
    bit [31:0] wr;
    read(R_REC_WR_INDEX, wr);
    if (wr >= ring_size) $error("host: REC_WR_INDEX %0d outside a ring of %0d", wr, ring_size);
    while (rd_index != wr && wr < ring_size) begin
      q.push_back(entry(rd_index));
      rd_index = (rd_index + 1) % ring_size;
    end
    write(R_REC_RD_INDEX, rd_index);
  endtask

  // SLOT WINDOW
  function bit [15:0] slot_addr(int unsigned slot, int unsigned offset);
    return 16'(32'(R_SLOT_BASE) + 32'(R_SLOT_STRIDE) * slot + offset);
  endfunction

  task write_word(int unsigned slot, int unsigned word, bit [63:0] value);
    bit [1:0] resp_lo;
    bit [1:0] resp_hi;
    axil.write(slot_addr(slot, 8 * word), value[31:0], resp_lo);
    axil.write(slot_addr(slot, 8 * word + 4), value[63:32], resp_hi);
    last_resp = resp_lo | resp_hi;
  endtask

  task read_word(int unsigned slot, int unsigned word, output bit [63:0] value);
    bit [1:0] resp_lo;
    bit [1:0] resp_hi;
    axil.read(slot_addr(slot, 8 * word), value[31:0], resp_lo);
    axil.read(slot_addr(slot, 8 * word + 4), value[63:32], resp_hi);
    last_resp = resp_lo | resp_hi;
  endtask

  task arm(int unsigned slot, output bit [1:0] resp);
    axil.write(slot_addr(slot, 32'(R_SLOT_CTRL)), 32'h1, resp);
  endtask

  // "disable" is a keyword
  task disable_slot(int unsigned slot, output bit [1:0] resp);
    axil.write(slot_addr(slot, 32'(R_SLOT_CTRL)), 32'h2, resp);
  endtask

  task commit_rate(int unsigned slot, bit [31:0] carr_rate, bit [31:0] code_rate,
                   bit [15:0] carr_step, bit [15:0] code_step, bit [31:0] target,
                   output bit [1:0] resp, output longint unsigned b_cycle);
    write(R_RATE_CARR, carr_rate);
    write(R_RATE_CODE, code_rate);
    write(R_RATE_STEPS, {code_step, carr_step});
    write(R_RATE_TARGET, target);
    axil.write(slot_addr(slot, 32'(R_SLOT_CTRL)), 32'h4, resp);
    b_cycle = axil.last_b_cycle;
  endtask

  task commit_mode(int unsigned slot, bit [4:0] int_len, bit [2:0] spacing, bit [4:0] partial,
                   bit wipe, bit [2:0] profile, bit align, bit [4:0] ms_in_bit, bit [31:0] target,
                   output bit [1:0] resp, output longint unsigned b_cycle);
    lmk_ctx_pkg::ctx_mode_t mode;
    mode = '0;
    mode.align = align;
    mode.ms_in_bit = ms_in_bit;
    mode.int_len = int_len;
    mode.spacing = spacing;
    mode.partial = partial;
    mode.wipe = wipe;
    mode.profile = profile;
    write(R_MODE_FIELDS, mode[31:0]);
    write(R_MODE_TARGET, target);
    axil.write(slot_addr(slot, 32'(R_SLOT_CTRL)), 32'h8, resp);
    b_cycle = axil.last_b_cycle;
  endtask

endclass
