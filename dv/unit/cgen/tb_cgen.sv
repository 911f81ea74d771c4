// Smoke testbench of the code generator that prints every window for the external code check.
module tb_cgen;
  import lmk_pkg::*;

  localparam int unsigned LATENCY = 5;
  localparam int unsigned WAIT_MAX = CGEN_REQ;  // registered grant, so one cycle over the ports
  localparam int unsigned RANDOM_PER_CODE = 8;
  localparam int unsigned GLO_PRN = 0;

  typedef struct {
    cgen_req_t req;
    int        grant_cycle;
  } pending_t;

  logic                     clk;
  logic                     rst_n;
  cgen_req_t [CGEN_REQ-1:0] req;
  logic      [CGEN_REQ-1:0] gnt;
  cgen_rsp_t [CGEN_REQ-1:0] rsp;

  lmk_cgen dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (req),
      .gnt_o (gnt),
      .rsp_o (rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  cgen_req_t work       [       $];
  cgen_req_t port_queue [CGEN_REQ] [$];
  pending_t  in_flight  [CGEN_REQ] [$];
  int        cycle;
  int        wait_cycles[CGEN_REQ];
  int        responses;
  int        errors;

  function automatic cgen_req_t make_req(band_e band, int prn, int chip);
    cgen_req_t r;
    r.valid = 1'b1;
    r.band  = band;
    r.prn   = PRN_W'(prn);
    r.chip  = CHIP_W'(chip);
    return r;
  endfunction

  // REQUEST LIST
  initial begin
    for (int prn = GPS_PRN_MIN; prn <= GPS_PRN_MAX; prn++) begin
      for (int chip = 0; chip < GPS_CODE_LEN; chip += CODE_WIN) begin
        work.push_back(make_req(BAND_GPS, prn, chip));
      end
      for (int n = 0; n < RANDOM_PER_CODE; n++) begin
        work.push_back(make_req(BAND_GPS, prn, $urandom_range(GPS_CODE_LEN - 1)));
      end
      work.push_back(make_req(BAND_GPS, prn, GPS_CODE_LEN));
    end
    for (int chip = 0; chip < GLO_CODE_LEN; chip += CODE_WIN) begin
      work.push_back(make_req(BAND_GLO, GLO_PRN, chip));
    end
    for (int n = 0; n < RANDOM_PER_CODE; n++) begin
      work.push_back(make_req(BAND_GLO, $urandom_range(63), $urandom_range(GLO_CODE_LEN - 1)));
      work.push_back(make_req(BAND_GLO, GLO_PRN, $urandom_range(1023, GLO_CODE_LEN)));
    end
    work.push_back(make_req(BAND_GPS, 0, 5));
    work.push_back(make_req(BAND_GPS, 38, 100));
    work.push_back(make_req(BAND_GPS, 63, 1000));
    work.shuffle();
    for (int n = 0; n < work.size(); n++) begin
      port_queue[n%CGEN_REQ].push_back(work[n]);
    end
  end

  // REQUEST DRIVERS
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < CGEN_REQ; p++) begin
        if (gnt[p] && !req[p].valid) begin
          $error("port %0d granted without a request", p);
          errors++;
        end
        if (gnt[p]) begin
          pending_t entry;
          entry.req         = req[p];
          entry.grant_cycle = cycle;
          in_flight[p].push_back(entry);
          void'(port_queue[p].pop_front());
          req[p].valid   <= 1'b0;
          wait_cycles[p] <= 0;
        end else if (req[p].valid) begin
          wait_cycles[p] <= wait_cycles[p] + 1;
        end
        if ((!req[p].valid || gnt[p]) && port_queue[p].size() > 0 && $urandom_range(3) != 0) begin
          req[p] <= port_queue[p][0];
        end
      end
    end
  end

  // RESPONSE CHECKS
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      for (int p = 0; p < CGEN_REQ; p++) begin
        if (wait_cycles[p] > int'(WAIT_MAX)) begin
          $error("port %0d waited %0d cycles for a grant", p, wait_cycles[p]);
          errors++;
        end
        if (in_flight[p].size() > 0 && in_flight[p][0].grant_cycle + int'(LATENCY) == cycle) begin
          pending_t entry;
          entry = in_flight[p].pop_front();
          if (!rsp[p].valid) begin
            $error("port %0d: no response %0d cycles after the grant", p, LATENCY);
            errors++;
          end else if (entry.req.band == BAND_GPS
                       && (entry.req.prn < GPS_PRN_MIN || entry.req.prn > GPS_PRN_MAX)) begin
            if (rsp[p].chips != '0) begin
              $error("PRN %0d is invalid but the window is %h", entry.req.prn, rsp[p].chips);
              errors++;
            end
          end else begin
            $display("CODE %s %0d %0d %04h", entry.req.band == BAND_GPS ? "GPS" : "GLO",
                     entry.req.band == BAND_GPS ? int'(entry.req.prn) : GLO_PRN, entry.req.chip,
                     rsp[p].chips);
          end
          responses++;
        end else if (rsp[p].valid) begin
          $error("port %0d: unexpected response", p);
          errors++;
        end
      end
    end
  end

  // SEQUENCE
  initial begin
    rst_n = 1'b0;
    req = '0;
    cycle = 0;
    responses = 0;
    errors = 0;
    for (int p = 0; p < CGEN_REQ; p++) begin
      wait_cycles[p] = 0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (responses == work.size());
    repeat (10) @(posedge clk);
    if (errors != 0) begin
      $error("tb_cgen: %0d errors", errors);
    end
    $display("tb_cgen: %0d windows, %0d errors", responses, errors);
    $finish;
  end

  initial begin
    #10ms;
    $error("tb_cgen: time-out with %0d of %0d windows", responses, work.size());
    $finish;
  end


  localparam longint unsigned WATCHDOG_DEFAULT = 64'd20_000;

  `include "lmk_watchdog.svh"

endmodule
