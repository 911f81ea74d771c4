interface lmk_tb_if (
  input logic clk
);

  logic                 rst_n;
  logic [3:0]           fe_valid;
  logic [3:0][3:0]      fe_i;
  logic [3:0][3:0]      fe_q;
  logic [3:0][5:0]      fe_gain;
  logic [3:0]           irq;
  logic                 pps;
  logic [1:0]           events;    // event_i of the top; "event" is a keyword
  longint unsigned      cycle;     // posedges seen since time 0
  logic                 aid_tvalid;
  logic                 aid_tready;
  logic [63:0]          aid_tdata;
  logic                 aid_tlast;

  initial cycle = 0;

  // The aiding port stays idle unless a test starts its source
  initial begin
    aid_tvalid = 1'b0;
    aid_tdata = '0;
    aid_tlast = 1'b0;
  end

  always @(posedge clk) cycle <= cycle + 1;

endinterface
