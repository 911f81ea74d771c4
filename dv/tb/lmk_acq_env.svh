`include "lmk_roll_gen.svh"

// Snapshot words as the search read them, filled by the probe bound into the snapshot unit
class lmk_snap_reads;
  static bit [63:0]   words[int];
  static int unsigned count;

  static function void note(int addr, bit [63:0] data);
    words[addr] = data;
    count++;
  endfunction

  static function void clear();
    words.delete();
    count = 0;
  endfunction
endclass

typedef struct {
  bit [31:0]   power;
  bit [15:0]   lag;
  int          bin;
} lmk_acq_peak_t;

typedef struct {
  bit            busy;
  bit            done;
  bit            rejected;
  lmk_acq_peak_t peak[4];
  bit [31:0]     noise_sum;
  bit [31:0]     noise_count;
} lmk_acq_result_t;

// Register access to the snapshot, the search and the clone
class lmk_acq_host;

  lmk_host         host;
  lmk_axil_driver  axil;

  function new(lmk_host host);
    this.host = host;
    this.axil = host.axil;
  endfunction

  // SNAPSHOT
  task snap_setup(int unsigned antenna, band_e band, int fdma, int unsigned length, bit half);
    host.write(lmk_reg_pkg::ADDR_SNAP_SOURCE,
               32'((antenna & 3) | (int'(band) << 4) | ((fdma & 15) << 8)));
    host.write(lmk_reg_pkg::ADDR_SNAP_LENGTH, 32'(length));
    host.write(lmk_reg_pkg::ADDR_SNAP_RATE, {31'h0, half});
  endtask

  // Start write, answered with its response and the cycle of BVALID
  task snap_start(output bit [1:0] resp, output longint unsigned b_cycle);
    axil.write(lmk_reg_pkg::ADDR_SNAP_CTRL, 32'h1, resp);
    b_cycle = axil.last_b_cycle;
  endtask

  task snap_status(output bit busy, output bit done, output bit rejected);
    bit [31:0] value;
    host.read(lmk_reg_pkg::ADDR_SNAP_STATUS, value);
    busy = value[lmk_reg_pkg::SNAP_STATUS_BUSY_LSB];
    done = value[lmk_reg_pkg::SNAP_STATUS_DONE_LSB];
    rejected = value[lmk_reg_pkg::SNAP_STATUS_REJECTED_LSB];
  endtask

  task snap_start_sample(output longint unsigned sample, output bit [31:0] phase);
    bit [31:0] lo;
    bit [31:0] hi;
    host.read(lmk_reg_pkg::ADDR_SNAP_START_LO, lo);
    host.read(lmk_reg_pkg::ADDR_SNAP_START_HI, hi);
    host.read(lmk_reg_pkg::ADDR_SNAP_PHASE, phase);
    sample = {hi, lo};
  endtask

  // SEARCH
  task acq_setup(int unsigned prn, band_e band, int unsigned lag_first, int unsigned lag_count,
                 int bin_first, int unsigned bin_count, bit [31:0] bin_spacing,
                 int unsigned coherent, int unsigned noncoherent);
    host.write(lmk_reg_pkg::ADDR_ACQ_SIGNAL, 32'((prn & 63) | (int'(band) << 8)));
    host.write(lmk_reg_pkg::ADDR_ACQ_LAGS, 32'((lag_first & 255) | ((lag_count & 255) << 16)));
    host.write(lmk_reg_pkg::ADDR_ACQ_BINS, 32'((bin_first & 16'hFFFF) | ((bin_count & 255) << 16)));
    host.write(lmk_reg_pkg::ADDR_ACQ_BIN_SPACING, bin_spacing);
    host.write(lmk_reg_pkg::ADDR_ACQ_INTEGRATION, 32'((coherent & 15) | ((noncoherent & 255) << 8)));
  endtask

  task acq_start(output bit [1:0] resp, output longint unsigned b_cycle);
    axil.write(lmk_reg_pkg::ADDR_ACQ_CTRL, 32'h1, resp);
    b_cycle = axil.last_b_cycle;
  endtask

  task acq_result(output lmk_acq_result_t result);
    bit [31:0] value;
    host.read(lmk_reg_pkg::ADDR_ACQ_STATUS, value);
    result.busy = value[lmk_reg_pkg::ACQ_STATUS_BUSY_LSB];
    result.done = value[lmk_reg_pkg::ACQ_STATUS_DONE_LSB];
    result.rejected = value[lmk_reg_pkg::ACQ_STATUS_REJECTED_LSB];
    for (int k = 0; k < 4; k++) begin
      bit [15:0] base = lmk_reg_pkg::ACQ_RESULT_BASE + 16'(k) * lmk_reg_pkg::ACQ_RESULT_STRIDE;
      host.read(base + lmk_reg_pkg::ADDR_ACQ_RESULT_POWER, result.peak[k].power);
      host.read(base + lmk_reg_pkg::ADDR_ACQ_RESULT_CELL, value);
      result.peak[k].lag = value[15:0];
      result.peak[k].bin = int'($signed(value[23:16]));
    end
    host.read(lmk_reg_pkg::ADDR_ACQ_NOISE_SUM, result.noise_sum);
    host.read(lmk_reg_pkg::ADDR_ACQ_NOISE_COUNT, result.noise_count);
  endtask

  // CLONE
  task clone_setup(int unsigned source, int unsigned target, int unsigned antenna,
                   bit [31:0] code_offset, bit [31:0] carr_offset, bit [31:0] freq_offset,
                   int unsigned int_len, int unsigned profile);
    host.write(lmk_reg_pkg::ADDR_CLONE_SLOTS,
               32'((source & 63) | ((target & 63) << 8) | ((antenna & 3) << 16)));
    host.write(lmk_reg_pkg::ADDR_CLONE_CODE_OFFSET, code_offset);
    host.write(lmk_reg_pkg::ADDR_CLONE_CARR_OFFSET, carr_offset);
    host.write(lmk_reg_pkg::ADDR_CLONE_FREQ_OFFSET, freq_offset);
    host.write(lmk_reg_pkg::ADDR_CLONE_MODE, 32'((int_len & 31) | ((profile & 7) << 8)));
  endtask

  task clone_start(output bit [1:0] resp, output longint unsigned b_cycle);
    axil.write(lmk_reg_pkg::ADDR_CLONE_CTRL, 32'h1, resp);
    b_cycle = axil.last_b_cycle;
  endtask

  task clone_status(output bit [3:0] value);
    bit [31:0] word;
    host.read(lmk_reg_pkg::ADDR_CLONE_STATUS, word);
    value = word[3:0];
  endtask

  // INTERRUPTS
  // Polls IRQ_STATUS until one of the bits is set, and returns the cycle of the read that saw it
  task wait_irq(bit [31:0] mask, longint unsigned limit, output bit [31:0] status,
                output longint unsigned seen);
    longint unsigned begin_cycle = host.axil.tb.cycle;
    do begin
      host.read(R_IRQ_STATUS, status);
      seen = host.axil.tb.cycle;
      if ((status & mask) != 0) return;
      repeat (16) @(posedge host.axil.tb.clk);
    end while (host.axil.tb.cycle - begin_cycle < limit);
  endtask

endclass
